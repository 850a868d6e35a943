// Assumptions on the task management inputs of the recovery unit.
module mo_fv_tm_env
  import mo_pkg::*;
#(
    parameter mo_cfg_t Cfg = MoSmallCfg,
    localparam int unsigned NumTmSlots = Cfg.NumTmSlots
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input glb_cfg_t                         glb_cfg_i,
    input tm_slot_req_t    [NumTmSlots-1:0] tm_slot_req_i,
    input logic            [NumTmSlots-1:0] tm_doorbell_i,
    input tm_slot_status_t [NumTmSlots-1:0] tm_status_i,
    input logic                             grant_lost_valid_i,
    input tag_t                             grant_lost_tag_i
);

  logic                          out_of_reset_q;
  logic         [          15:0] tick_q;
  logic         [          14:0] cmd_timeout_q;
  logic         [          14:0] tm_timeout_q;
  tm_slot_req_t [NumTmSlots-1:0] slot_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    tick_q        <= glb_cfg_i.tick_cycles;
    cmd_timeout_q <= glb_cfg_i.cmd_timeout;
    tm_timeout_q  <= glb_cfg_i.tm_timeout;
    slot_req_q    <= tm_slot_req_i;
  end

  // TIMER SETTINGS
  // Timer settings are written only while the engine is idle, so they hold from reset on.
  always_comb begin
    assume (glb_cfg_i.tick_cycles >= 16'd256 && glb_cfg_i.tm_timeout != '0);
    if (rst_ni && out_of_reset_q) begin
      assume (glb_cfg_i.tick_cycles == tick_q && glb_cfg_i.cmd_timeout == cmd_timeout_q
              && glb_cfg_i.tm_timeout == tm_timeout_q);
    end
  end

  // SLOT REGISTERS
  // Request fields change only while their slot is idle, and the escalation slot has no doorbell.
  for (genvar s = 0; s < NumTmSlots; s++) begin : gen_slot
    always_comb begin
      if (rst_ni && out_of_reset_q && tm_status_i[s].busy) begin
        assume (tm_slot_req_i[s] == slot_req_q[s]);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!tm_doorbell_i[EscSlot]);
      if (grant_lost_valid_i) begin
        assume (32'(grant_lost_tag_i) < Cfg.NumTags);
      end
    end
  end

endmodule
