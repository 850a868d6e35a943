// Proof harness for one entry and one free per retire record in the completion writer.
module mo_fv_cpl_once
  import mo_pkg::*;
#(
    parameter mo_cfg_t Cfg = MoSmallCfg,
    localparam int unsigned NumTags = Cfg.NumTags,
    localparam int unsigned NumQueues = Cfg.NumQueues
) (
    input logic clk_i,
    input logic rst_ni,

    // Watched tag, held for the whole trace
    input logic [$clog2(Cfg.NumTags)-1:0] watch_i,

    // Retire records from recovery
    input logic    retire_valid_i,
    input retire_t retire_i,
    input logic    answer_valid_i,
    input answer_t answer_i,

    // Completion writer inputs
    input glb_cfg_t                 glb_cfg_i,
    input sq_cfg_t  [NumQueues-1:0] sq_cfg_i,
    input cq_cfg_t  [NumQueues-1:0] cq_cfg_i,
    input qptr_t    [NumQueues-1:0] cq_head_i,
    input logic     [NumQueues-1:0] cq_head_wr_i,
    input qptr_t    [NumQueues-1:0] sq_head_i,
    input logic                     cpl_wr_ready_i,
    input logic                     cpl_ack_valid_i,
    input logic                     cpl_ack_err_i
);

  localparam int unsigned TagIdxWidth = $clog2(NumTags);
  localparam int unsigned CountWidth = 5;

  typedef logic [TagIdxWidth-1:0] tag_idx_t;

  // verilator lint_off UNUSEDSIGNAL
  qptr_t       [NumQueues-1:0] cq_tail;
  logic        [NumQueues-1:0] irq;
  logic                        cpl_idle;
  logic                        err_valid;
  err_ev_t                     err;
  // verilator lint_on UNUSEDSIGNAL
  logic                        retire_ready;
  logic                        cpl_wr_valid;
  cpl_wr_req_t                 cpl_wr;
  logic                        free_valid;
  tag_t                        free_tag;

  // UNIT
  mo_cpl #(
      .Cfg(Cfg)
  ) u_cpl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .glb_cfg_i      (glb_cfg_i),
      .sq_cfg_i       (sq_cfg_i),
      .cq_cfg_i       (cq_cfg_i),
      .cq_head_i      (cq_head_i),
      .cq_head_wr_i   (cq_head_wr_i),
      .sq_head_i      (sq_head_i),
      .answer_valid_i (answer_valid_i),
      .answer_i       (answer_i),
      .retire_valid_i (retire_valid_i),
      .retire_ready_o (retire_ready),
      .retire_i       (retire_i),
      .cpl_wr_valid_o (cpl_wr_valid),
      .cpl_wr_ready_i (cpl_wr_ready_i),
      .cpl_wr_o       (cpl_wr),
      .cpl_ack_valid_i(cpl_ack_valid_i),
      .cpl_ack_err_i  (cpl_ack_err_i),
      .free_valid_o   (free_valid),
      .free_tag_o     (free_tag),
      .cq_tail_o      (cq_tail),
      .irq_o          (irq),
      .idle_o         (cpl_idle),
      .err_valid_o    (err_valid),
      .err_o          (err)
  );

  // RESET AND WATCHED TAG
  logic     started_q = 1'b0;
  logic     out_of_reset_q;
  tag_idx_t watch_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    watch_q   <= watch_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (watch_i == watch_q);
    end
  end

  // ENVIRONMENT
  // Recovery offers a record only for a tag whose last record was freed, as
  // mo_fv_one_cpl proves, and holds it until taken. Only the watched tag has bit 0
  // of its command identifier set, so an entry with that bit belongs to it.
  logic    [   NumTags-1:0] taken_q;
  logic                     retire_wait_q;
  retire_t                  retire_held_q;
  logic                     retire_fire;
  logic    [CountWidth-1:0] writes_q;  // entry writes taken and not yet acknowledged
  logic                     write_fire;
  logic                     free_fire;

  assign retire_fire = retire_valid_i && retire_ready;
  assign write_fire  = cpl_wr_valid && cpl_wr_ready_i;
  assign free_fire   = free_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q       <= '0;
      retire_wait_q <= 1'b0;
    end else begin
      retire_wait_q <= retire_valid_i && !retire_ready;
      if (free_fire) begin
        taken_q[tag_idx_t'(free_tag)] <= 1'b0;
      end
      if (retire_fire) begin
        taken_q[tag_idx_t'(retire_i.tag)] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    retire_held_q <= retire_i;
  end

  always_comb begin
    if (rst_ni) begin
      if (retire_wait_q) begin
        assume (retire_valid_i && retire_i == retire_held_q);
      end
      if (retire_valid_i) begin
        assume (32'(retire_i.tag) < NumTags && 32'(retire_i.sq_id) < NumQueues);
        assume (!taken_q[tag_idx_t'(retire_i.tag)]);
        assume ((retire_i.tag == tag_t'(watch_q)) == retire_i.cmd_id[0]);
      end
    end
  end

  // The DMA acknowledges entry writes in the order it took them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_q <= '0;
    end else begin
      writes_q <= writes_q + CountWidth'(write_fire) - CountWidth'(cpl_ack_valid_i);
    end
  end

  always_comb begin
    if (rst_ni && cpl_ack_valid_i) begin
      assume (writes_q != '0);
    end
  end

  // WATCHED TAG
  logic                  picked_q;
  logic                  written_q;
  logic                  acked_q;
  logic [CountWidth-1:0] ahead_q;  // acknowledgements due before the watched entry
  logic                  watch_pick;
  logic                  watch_write;
  logic                  watch_ack;
  logic                  watch_free;

  assign watch_pick  = retire_fire && retire_i.tag == tag_t'(watch_q);
  assign watch_write = write_fire && cpl_wr.data[0];
  assign watch_ack   = cpl_ack_valid_i && written_q && !acked_q && ahead_q == '0;
  assign watch_free  = free_fire && free_tag == tag_t'(watch_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      picked_q  <= 1'b0;
      written_q <= 1'b0;
      acked_q   <= 1'b0;
      ahead_q   <= '0;
    end else begin
      if (watch_pick) begin
        picked_q  <= 1'b1;
        written_q <= 1'b0;
        acked_q   <= 1'b0;
      end else if (watch_free) begin
        picked_q <= 1'b0;
      end
      if (watch_write) begin
        written_q <= 1'b1;
        ahead_q   <= writes_q - CountWidth'(cpl_ack_valid_i);
      end else if (cpl_ack_valid_i && ahead_q != '0) begin
        ahead_q <= ahead_q - 1'b1;
      end
      if (watch_ack) begin
        acked_q <= 1'b1;
      end
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // One entry per record, written after the record was taken
      if (watch_write) begin
        write_once : assert (picked_q && !written_q);
      end
      // Free only of a taken tag, after its entry's own acknowledgement
      if (free_fire) begin
        free_taken : assert (32'(free_tag) < NumTags && taken_q[tag_idx_t'(free_tag)]);
      end
      if (watch_free) begin
        free_after_ack : assert (written_q && acked_q);
      end
    end
  end

  // COVERS
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover_free : cover (watch_free);
      cover_write_behind : cover (watch_write && writes_q != '0);
    end
  end

endmodule
