// Two-stage round-robin picker over the tags that are ready to retire.
module mo_tm_retire
  import mo_pkg::*;
#(
    parameter int unsigned NumTags = 256,
    parameter type field_t = logic
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic   [NumTags-1:0] ready_i,
    input  field_t               fields_i     [NumTags],
    input  logic                 take_i,
    output logic                 pick_valid_o,
    output tag_t                 pick_tag_o,
    output logic   [NumTags-1:0] pick_onehot_o,
    output field_t               pick_fields_o
);

  localparam int unsigned GroupSize = (NumTags >= 16) ? 16 : 2 ** $clog2(NumTags);
  localparam int unsigned NumGroups = (NumTags + GroupSize - 1) / GroupSize;
  localparam int unsigned IdxWidth = (GroupSize > 1) ? $clog2(GroupSize) : 1;
  localparam int unsigned GroupWidth = (NumGroups > 1) ? $clog2(NumGroups) : 1;
  localparam int unsigned PaddedTags = NumGroups * GroupSize;
  localparam int unsigned PadIdxWidth = (PaddedTags > 1) ? $clog2(PaddedTags) : 1;

  typedef logic [IdxWidth-1:0] idx_t;
  typedef logic [GroupSize-1:0] group_t;

  // Bit i of the result is set when any bit below i is set.
  function automatic group_t below_any(input group_t bits);
    group_t acc;
    acc = bits << 1;
    for (int unsigned span = 1; span < GroupSize; span = span * 2) begin
      acc = acc | (acc << span);
    end
    return acc;
  endfunction

  function automatic idx_t one_hot_index(input group_t bits);
    idx_t index;
    index = '0;
    for (int unsigned i = 0; i < GroupSize; i++) begin
      if (bits[i]) begin
        index = index | IdxWidth'(i);
      end
    end
    return index;
  endfunction

  logic   [PaddedTags-1:0] ready_pad;
  logic   [ NumGroups-1:0] cand_valid_q;
  idx_t   [ NumGroups-1:0] cand_idx;
  group_t [ NumGroups-1:0] cand_hot_q;
  group_t [ NumGroups-1:0] cand_above_q;
  logic   [ NumGroups-1:0] cand_ok;
  field_t                  cand_fields  [NumGroups];
  logic                    top_valid;
  logic   [ NumGroups-1:0] top_grant;
  // The group index is part of the tag only when there are several groups.
  // verilator lint_off UNUSEDSIGNAL
  logic   [GroupWidth-1:0] top_idx;
  // verilator lint_on UNUSEDSIGNAL
  logic                    still_ready;
  logic                    fire;

  assign ready_pad = PaddedTags'(ready_i);

  // STAGE ONE
  // Each group keeps its own round-robin mask and moves it past a candidate
  // only when that candidate is picked. The mask is loaded from registers, so
  // the ready inputs reach only the candidate registers in this stage.
  for (genvar g = 0; g < NumGroups; g++) begin : gen_group
    group_t group_ready;
    group_t masked;
    logic   masked_any;
    group_t masked_above;
    group_t ready_above;
    group_t group_grant;
    group_t group_above;
    group_t cand_below;
    logic   same_masked;
    logic   same_ready;
    logic   same;
    logic   picked;
    group_t mask_q;

    assign group_ready = ready_pad[g*GroupSize+:GroupSize];
    assign masked = group_ready & mask_q;
    assign masked_any = masked != '0;
    // The grant is one-hot, so this group's own ready check stands in for the
    // OR over all groups in fire and keeps that OR and its fan-out off the masks.
    assign picked = top_grant[g] && cand_ok[g] && take_i;

    // Masked and plain searches run side by side, and the select comes last,
    // to keep the late ready inputs off a chain of two searches.
    assign masked_above = below_any(masked);
    assign ready_above = below_any(group_ready);
    assign group_grant = masked_any ? (masked & ~masked_above) : (group_ready & ~ready_above);
    assign group_above = masked_any ? masked_above : ready_above;

    // The new candidate equals the current one when the current one is still
    // requested and nothing below it is. The bits below it come from the
    // candidate registers, so no search sits in front of this check.
    assign cand_below = ~(cand_above_q[g] | cand_hot_q[g]);
    assign same_masked = ((masked & cand_hot_q[g]) != '0) && ((masked & cand_below) == '0);
    assign same_ready = ((group_ready & cand_hot_q[g]) != '0) && ((group_ready & cand_below) == '0);
    assign same = masked_any ? same_masked : same_ready;

    // The ready vector shows a picked tag for one more cycle, so a candidate
    // equal to this cycle's pick is cancelled.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mask_q          <= '1;
        cand_valid_q[g] <= 1'b0;
        cand_hot_q[g]   <= '0;
        cand_above_q[g] <= '0;
      end else begin
        if (picked) begin
          mask_q <= cand_above_q[g];
        end
        cand_valid_q[g] <= (group_ready != '0) && !(picked && same);
        cand_hot_q[g]   <= group_grant;
        cand_above_q[g] <= group_above;
      end
    end

    // The index is encoded from the one-hot register when it is read.
    assign cand_idx[g] = one_hot_index(cand_hot_q[g]);

    // A candidate must still be ready, because a tag can leave the ready set at any time.
    // The one-hot copy of the candidate keeps the check and the field read free
    // of an index decode.
    assign cand_ok[g]  = (group_ready & cand_hot_q[g]) != '0;

    // Each candidate's fields are read beside the ready check, so only a 16-way
    // select follows the second stage.
    always_comb begin
      cand_fields[g] = '0;
      for (int unsigned i = 0; i < GroupSize; i++) begin
        if (g * GroupSize + i < NumTags && cand_hot_q[g][i]) begin
          cand_fields[g] = field_t'(cand_fields[g] | fields_i[g*GroupSize+i]);
        end
      end
    end

`ifndef SYNTHESIS
    cand_hot_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     cand_valid_q[g] |-> cand_hot_q[g] == (GroupSize'(1) << cand_idx[g]));
    cand_one_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(cand_hot_q[g]));
    cand_above_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cand_above_q[g] == below_any(
        cand_hot_q[g]
    ));
    picked_fire_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) picked == (fire && top_grant[g]));
`endif

    for (genvar i = 0; i < GroupSize; i++) begin : gen_slot
      if (g * GroupSize + i < NumTags) begin : gen_real
        assign pick_onehot_o[g*GroupSize+i] = top_grant[g] && cand_hot_q[g][i];
      end
    end
  end

  // STAGE TWO
  // The groups are arbitrated on their registered candidates. A granted
  // candidate that has left the ready set gives a one-cycle bubble, and its
  // group offers a fresh one in the next cycle.
  mo_rr_arb #(
      .NumReq(NumGroups)
  ) u_top_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (cand_valid_q),
      .accept_i   (fire),
      .valid_o    (top_valid),
      .grant_o    (top_grant),
      .grant_idx_o(top_idx)
  );

  assign still_ready = (top_grant & cand_ok) != '0;
  assign fire = top_valid && still_ready && take_i;
  assign pick_valid_o = top_valid && still_ready;

  if (NumGroups > 1) begin : gen_tag_many
    assign pick_tag_o = (TagWidth'(top_idx) << IdxWidth) | TagWidth'(cand_idx[top_idx]);
  end else begin : gen_tag_one
    assign pick_tag_o = TagWidth'(cand_idx[0]);
  end

  always_comb begin
    pick_fields_o = '0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      if (top_grant[g]) begin
        pick_fields_o = field_t'(pick_fields_o | cand_fields[g]);
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); pick_ready_a :
  assert property (pick_valid_o |-> ready_pad[pick_tag_o[PadIdxWidth-1:0]]);
  pick_range_a :
  assert property (pick_valid_o |-> 32'(pick_tag_o) < NumTags);
  pick_onehot_a :
  assert property (pick_valid_o |-> $onehot(
      pick_onehot_o
  ) && pick_onehot_o[pick_tag_o[PadIdxWidth-1:0]]);
  pick_fields_a :
  assert property (pick_valid_o |-> pick_fields_o == fields_i[pick_tag_o[PadIdxWidth-1:0]]);
`endif

endmodule
