// Recovery unit: per-tag lifecycle flags, walk fields and the retire picker.
module mo_tm
  import mo_pkg::*;
#(
    parameter mo_cfg_t Cfg = MoDefaultCfg,
    localparam int unsigned NumTags = Cfg.NumTags
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration and slot registers
    input  glb_cfg_t                         glb_cfg_i,
    input  tm_slot_req_t    [Cfg.NumTmSlots-1:0] tm_slot_req_i,
    input  logic            [Cfg.NumTmSlots-1:0] tm_doorbell_i,
    output tm_slot_status_t [Cfg.NumTmSlots-1:0] tm_status_o,

    // Allocation
    input  logic   alloc_valid_i,
    output logic   alloc_ready_o,
    // Only the tag, its error and the walk fields are kept.
    // verilator lint_off UNUSEDSIGNAL
    input  alloc_t alloc_i,
    // verilator lint_on UNUSEDSIGNAL

    // Transmit builder
    input logic cmd_sent_valid_i,
    input tag_t cmd_sent_tag_i,
    input logic cmd_done_valid_i,
    input tag_t cmd_done_tag_i,
    // A dropped command matters only to an abort, and nothing sets aborting yet.
    // verilator lint_off UNUSEDSIGNAL
    input logic cmd_done_dropped_i,
    // verilator lint_on UNUSEDSIGNAL

    // Answers and tag errors
    input logic                        answer_valid_i,
    // The completion writer keeps the answer record, and only its tag is read here.
    // verilator lint_off UNUSEDSIGNAL
    input answer_t                     answer_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic     [NumTagErrSrc-1:0] tag_err_valid_i,
    input tag_err_t [NumTagErrSrc-1:0] tag_err_i,
    input logic                        tm_resp_valid_i,
    input tm_resp_t                    tm_resp_i,
    input logic                        grant_lost_valid_i,
    input tag_t                        grant_lost_tag_i,

    // Retire conditions
    input logic [NumTags-1:0] dma_busy_i,
    input logic [NumTags-1:0] grant_held_i,

    // Flag vectors
    output logic [NumTags-1:0] live_o,
    output logic [NumTags-1:0] answered_o,
    output logic [NumTags-1:0] aborting_o,
    output logic [NumTags-1:0] rtt_block_o,
    output logic [NumTags-1:0] cmd_drop_o,

    // Task management requests and entries
    output logic    tm_req_valid_o,
    input  logic    tm_req_ready_i,
    output tm_req_t tm_req_o,
    output logic    cmd_hold_o,
    output logic    tm_cpl_valid_o,
    input  logic    tm_cpl_ready_i,
    output tm_cpl_t tm_cpl_o,
    output logic    fatal_o,
    output logic    idle_o,
    output logic    late_o,
    output logic    err_valid_o,
    output err_ev_t err_o,

    // Retire and free
    output logic    retire_valid_o,
    input  logic    retire_ready_i,
    output retire_t retire_o,
    input  logic    free_valid_i,
    input  tag_t    free_tag_i
);

  localparam int unsigned TagIdxWidth = (NumTags > 1) ? $clog2(NumTags) : 1;

  assign tm_status_o = '0;
  assign tm_req_valid_o = 1'b0;
  assign tm_req_o = '0;
  assign cmd_hold_o = 1'b0;
  assign tm_cpl_valid_o = 1'b0;
  assign tm_cpl_o = '0;
  assign fatal_o = 1'b0;
  assign idle_o = 1'b1;
  assign late_o = 1'b0;
  assign err_valid_o = 1'b0;
  assign err_o = '0;
  assign rtt_block_o = aborting_q;
  assign cmd_drop_o = aborting_q;

  typedef logic [TagIdxWidth-1:0] tag_idx_t;

  // LIFECYCLE FLAGS
  logic       [NumTags-1:0] live_q;
  logic       [NumTags-1:0] answered_q;
  logic       [NumTags-1:0] retiring_q;
  logic       [NumTags-1:0] aborting_q;
  logic       [NumTags-1:0] cmd_pending_q;
  ans_src_e                 source_q      [NumTags];
  err_code_e                error_q       [NumTags];

  // The walk reads these, and the abort and reset walks are not in place yet.
  // verilator lint_off UNUSEDSIGNAL
  logic       [NumTags-1:0] sent_q;
  lun_t                     lun_q         [NumTags];
  desc_kind_e               kind_q        [NumTags];
  // verilator lint_on UNUSEDSIGNAL

  // Walk fields
  qid_t                     sq_id_q       [NumTags];
  cmd_id_t                  cmd_id_q      [NumTags];

  // RETIRE
  typedef struct packed {
    qid_t      sq_id;
    cmd_id_t   cmd_id;
    ans_src_e  source;
    err_code_e error;
  } retire_field_t;

  logic          [NumTags-1:0] ready;
  retire_field_t               fields         [NumTags];
  logic          [NumTags-1:0] pick_onehot;
  retire_field_t               pick_fields;
  logic                        pick_valid;
  tag_t                        pick_tag;
  tag_idx_t                    pick_idx;
  logic                        take;
  logic                        pick;
  logic                        retire_valid_q;
  retire_t                     retire_q;
  logic                        alloc_ready_q;

  // Allocation is refused until the first cycle after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ready_q <= 1'b0;
    end else begin
      alloc_ready_q <= 1'b1;
    end
  end

  assign alloc_ready_o = alloc_ready_q;

  // PER-TAG UPDATE
  // Events of several units can name one tag in one cycle, and each flag merges them.
  for (genvar t = 0; t < NumTags; t++) begin : gen_tag
    logic      alloc_hit;
    logic      free_hit;
    logic      sent_hit;
    logic      done_hit;
    logic      answer_hit;
    logic      pick_hit;
    logic      err_hit;
    err_code_e err_code;

    assign alloc_hit  = alloc_valid_i && (alloc_i.tag == TagWidth'(t));
    assign free_hit   = free_valid_i && (free_tag_i == TagWidth'(t));
    assign sent_hit   = cmd_sent_valid_i && (cmd_sent_tag_i == TagWidth'(t));
    assign done_hit   = cmd_done_valid_i && (cmd_done_tag_i == TagWidth'(t));
    assign answer_hit = answer_valid_i && (answer_i.tag == TagWidth'(t));
    assign pick_hit   = pick && pick_onehot[t];

    // First error source wins when several name this tag together
    always_comb begin
      err_hit  = 1'b0;
      err_code = ErrNone;
      for (int s = NumTagErrSrc - 1; s >= 0; s--) begin
        if (tag_err_valid_i[s] && tag_err_i[s].tag == TagWidth'(t)
            && tag_err_i[s].code != ErrNone) begin
          err_hit  = 1'b1;
          err_code = tag_err_i[s].code;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        live_q[t]        <= 1'b0;
        sent_q[t]        <= 1'b0;
        answered_q[t]    <= 1'b0;
        retiring_q[t]    <= 1'b0;
        aborting_q[t]    <= 1'b0;
        cmd_pending_q[t] <= 1'b0;
        source_q[t]      <= AnsDevice;
        error_q[t]       <= ErrNone;
      end else if (free_hit) begin
        live_q[t]        <= 1'b0;
        sent_q[t]        <= 1'b0;
        answered_q[t]    <= 1'b0;
        retiring_q[t]    <= 1'b0;
        aborting_q[t]    <= 1'b0;
        cmd_pending_q[t] <= 1'b0;
        source_q[t]      <= AnsDevice;
        error_q[t]       <= ErrNone;
      end else if (alloc_hit) begin
        live_q[t]     <= 1'b1;
        sent_q[t]     <= 1'b0;
        retiring_q[t] <= 1'b0;
        aborting_q[t] <= 1'b0;
        error_q[t]    <= alloc_i.error;
        // A descriptor that failed its checks is answered here and never sent.
        if (alloc_i.error != ErrNone) begin
          answered_q[t]    <= 1'b1;
          cmd_pending_q[t] <= 1'b0;
          source_q[t]      <= AnsNotSent;
        end else begin
          answered_q[t]    <= 1'b0;
          cmd_pending_q[t] <= 1'b1;
          source_q[t]      <= AnsDevice;
        end
      end else begin
        if (sent_hit) begin
          sent_q[t] <= 1'b1;
        end
        if (done_hit) begin
          cmd_pending_q[t] <= 1'b0;
        end
        if (answer_hit && live_q[t] && !answered_q[t]) begin
          answered_q[t] <= 1'b1;
          source_q[t]   <= AnsDevice;
        end
        if (pick_hit) begin
          retiring_q[t] <= 1'b1;
        end
        if (err_hit && live_q[t] && error_q[t] == ErrNone) begin
          error_q[t] <= err_code;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc_hit) begin
        lun_q[t]    <= alloc_i.lun;
        sq_id_q[t]  <= alloc_i.sq_id;
        cmd_id_q[t] <= alloc_i.cmd_id;
        kind_q[t]   <= alloc_i.kind;
      end
    end

`ifndef SYNTHESIS
    alloc_free_apart_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(alloc_hit && free_hit));
`endif
  end

  assign live_o = live_q;
  assign answered_o = answered_q;
  assign aborting_o = aborting_q;

  // RETIRE PICKER
  assign ready = live_q & answered_q & ~retiring_q & ~cmd_pending_q & ~dma_busy_i & ~grant_held_i;

  for (genvar t = 0; t < NumTags; t++) begin : gen_field
    assign fields[t] = '{
            sq_id: sq_id_q[t],
            cmd_id: cmd_id_q[t],
            source: source_q[t],
            error: error_q[t]
        };
  end

  mo_tm_retire #(
      .NumTags(NumTags),
      .field_t(retire_field_t)
  ) u_retire (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ready_i      (ready),
      .fields_i     (fields),
      .take_i       (take),
      .pick_valid_o (pick_valid),
      .pick_tag_o   (pick_tag),
      .pick_onehot_o(pick_onehot),
      .pick_fields_o(pick_fields)
  );

  assign take = !retire_valid_q || retire_ready_i;
  assign pick = pick_valid && take;
  assign pick_idx = tag_idx_t'(pick_tag);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_valid_q <= 1'b0;
    end else if (take) begin
      retire_valid_q <= pick_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick) begin
      retire_q <= '{
          tag: pick_tag,
          sq_id: pick_fields.sq_id,
          cmd_id: pick_fields.cmd_id,
          source: pick_fields.source,
          error: pick_fields.error
      };
    end
  end

  assign retire_valid_o = retire_valid_q;
  assign retire_o = retire_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); alloc_not_live_a :
  assert property (alloc_valid_i |-> !live_q[tag_idx_t'(alloc_i.tag)]);
  alloc_range_a :
  assert property (alloc_valid_i |-> 32'(alloc_i.tag) < NumTags);
  pick_once_a :
  assert property (pick |-> !retiring_q[pick_idx]);
  pick_ready_a :
  assert property (pick |-> ready[pick_idx]);
  free_retiring_a :
  assert property (free_valid_i |-> retiring_q[tag_idx_t'(free_tag_i)]);
  retire_stable_a :
  assert property (retire_valid_o && !retire_ready_i |=> retire_valid_o && $stable(retire_o));
  retire_flag_a :
  assert property (retire_valid_o |-> retiring_q[tag_idx_t'(retire_o.tag)]);
`endif

endmodule
