// Shared walk of the tag table, compared against every walking slot in one pass.
module mo_tm_walk
  import mo_pkg::*;
  import mo_tm_pkg::*;
#(
    parameter  int unsigned NumTags     = 256,
    parameter  int unsigned NumSlots    = 8,
    localparam int unsigned TagIdxWidth = (NumTags > 1) ? $clog2(NumTags) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Slots
    input  logic       [NumSlots-1:0] join_i,
    input  logic       [NumSlots-1:0] in_walk_i,
    input  walk_crit_t                crit_i    [NumSlots],
    output logic       [NumSlots-1:0] lap_done_o,

    // Tag table
    input logic       [NumTags-1:0] live_i,
    input logic       [NumTags-1:0] answered_i,
    input desc_kind_e               kind_i    [NumTags],
    input lun_t                     lun_i     [NumTags],
    input qid_t                     sq_id_i   [NumTags],
    input cmd_id_t                  cmd_id_i  [NumTags],

    // Write-back of one tag, a cycle after its compare
    output logic                wb_valid_o,
    output tag_t                wb_tag_o,
    output lun_t                wb_lun_o,
    output logic [NumSlots-1:0] wb_found_o,  // Abort Task or Query Task target
    output logic [NumSlots-1:0] wb_any_o,    // scoped sent or not
    output logic [NumSlots-1:0] wb_sent_o    // scoped only if sent by write-back
);

  // A lap reads NumTags tags, then waits for its last tag to pass the compare
  // and write-back stages before it reports done.
  localparam int unsigned LapEnd = NumTags + 2;
  localparam int unsigned CountWidth = $clog2(LapEnd + 1);

  typedef logic [TagIdxWidth-1:0] tag_idx_t;
  typedef logic [CountWidth-1:0] count_t;

  // LAP COUNTERS
  count_t                  count_q[NumSlots];
  logic     [NumSlots-1:0] member;
  logic                    active;
  tag_idx_t                ptr_q;

  for (genvar s = 0; s < NumSlots; s++) begin : gen_lap
    assign member[s] = in_walk_i[s] && (32'(count_q[s]) < NumTags);
    assign lap_done_o[s] = in_walk_i[s] && (32'(count_q[s]) == LapEnd);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[s] <= '0;
      end else if (join_i[s]) begin
        count_q[s] <= '0;
      end else if (in_walk_i[s] && 32'(count_q[s]) != LapEnd) begin
        count_q[s] <= count_q[s] + 1'b1;
      end
    end

`ifndef SYNTHESIS
    // Bounds the lap however many slots walk together
    lap_bound_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     join_i[s] |-> ##(LapEnd + 1) (lap_done_o[s] || !in_walk_i[s]));
`endif
  end

  assign active = |member;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
    end else if (active) begin
      ptr_q <= (32'(ptr_q) == NumTags - 1) ? '0 : ptr_q + 1'b1;
    end
  end

  // READ STAGE
  logic       [NumSlots-1:0] read_member_q;
  tag_idx_t                  read_idx_q;
  logic                      read_live_q;
  logic                      read_answered_q;
  desc_kind_e                read_kind_q;
  lun_t                      read_lun_q;
  qid_t                      read_sq_id_q;
  cmd_id_t                   read_cmd_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_member_q <= '0;
      read_idx_q    <= '0;
    end else begin
      read_member_q <= member;
      read_idx_q    <= ptr_q;
    end
  end

  always_ff @(posedge clk_i) begin
    read_live_q     <= live_i[ptr_q];
    read_answered_q <= answered_i[ptr_q];
    read_kind_q     <= kind_i[ptr_q];
    read_lun_q      <= lun_i[ptr_q];
    read_sq_id_q    <= sq_id_i[ptr_q];
    read_cmd_id_q   <= cmd_id_i[ptr_q];
  end

  // COMPARE STAGE
  logic [NumSlots-1:0] found;
  logic [NumSlots-1:0] any;
  logic [NumSlots-1:0] sent;
  logic                open;
  logic                scsi;

  assign open = read_live_q && !read_answered_q;
  assign scsi = read_kind_q == DescScsi;

  for (genvar s = 0; s < NumSlots; s++) begin : gen_compare
    logic in_lap;
    logic task_hit;
    logic lun_hit;
    logic own_hit;

    assign in_lap = read_member_q[s] && in_walk_i[s];
    assign task_hit = open && scsi && read_sq_id_q == crit_i[s].sq_id
        && read_cmd_id_q == crit_i[s].cmd_id;
    assign lun_hit = open && scsi && read_lun_q == crit_i[s].lun;
    assign own_hit = read_live_q && crit_i[s].own_valid
        && crit_i[s].own_tag == TagWidth'(read_idx_q);

    assign found[s] = in_lap && crit_i[s].kind == WalkTask && task_hit;
    assign any[s] = found[s] || (in_lap && own_hit);
    assign sent[s] = in_lap && ((crit_i[s].kind == WalkLun && lun_hit)
        || (crit_i[s].kind == WalkTarget && open));
  end

  // WRITE-BACK STAGE
  logic                    wb_valid_q;
  tag_idx_t                wb_idx_q;
  lun_t                    wb_lun_q;
  logic     [NumSlots-1:0] wb_found_q;
  logic     [NumSlots-1:0] wb_any_q;
  logic     [NumSlots-1:0] wb_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
      wb_idx_q   <= '0;
      wb_found_q <= '0;
      wb_any_q   <= '0;
      wb_sent_q  <= '0;
    end else begin
      wb_valid_q <= |(found | any | sent);
      wb_idx_q   <= read_idx_q;
      wb_found_q <= found;
      wb_any_q   <= any;
      wb_sent_q  <= sent;
    end
  end

  always_ff @(posedge clk_i) begin
    wb_lun_q <= read_lun_q;
  end

  // A slot that ended early, on a device-lost verdict, drops its pending writes.
  assign wb_valid_o = wb_valid_q;
  assign wb_tag_o   = TagWidth'(wb_idx_q);
  assign wb_lun_o   = wb_lun_q;
  assign wb_found_o = wb_found_q & in_walk_i;
  assign wb_any_o   = wb_any_q & in_walk_i;
  assign wb_sent_o  = wb_sent_q & in_walk_i;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); join_idle_a :
  assert property ((join_i & in_walk_i) == '0);
  ptr_range_a :
  assert property (32'(ptr_q) < NumTags);
  wb_range_a :
  assert property (wb_valid_o |-> 32'(wb_tag_o) < NumTags);
`endif

endmodule
