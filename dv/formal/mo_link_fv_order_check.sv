// Receiver commits held against the frames seen at the PHY receive port.
module mo_link_fv_order_check
  import mo_link_pkg::*;
#(
    parameter mo_link_cfg_t Cfg = MoLinkDefaultCfg,
    parameter int unsigned QueueDepth = 4,  // good frames ended and not yet committed
    parameter bit CheckCrc = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input link_state_e state_i,
    input logic        session_i,
    input logic        flush_i,

    input logic [WordWidth-1:0] phy_data_i,
    input logic                 phy_ctrl_i,
    input logic                 phy_err_i,
    input logic                 phy_valid_i,

    input logic   commit_valid_i,
    input bytes_t commit_bytes_i,
    input logic   commit_first_i,
    input logic   commit_last_i,
    input seq_t   expected_seq_i,

    input logic    free_valid_i,
    input credit_t free_charge_i
);

  localparam int unsigned QueueIdxWidth = $clog2(QueueDepth);
  localparam int unsigned HeldWidth = CreditWidth + 1;

  typedef struct packed {
    seq_t   seq;
    bytes_t bytes;
    logic   first;
    logic   last;
  } frame_t;

  // FRAMES AT THE PORT
  // Frame boundaries follow the specification's rules, and a frame counts as
  // good only with its word count, no symbol error and, with CheckCrc, its CRC-32.
  logic   [              7:0] word_type;
  logic                       is_start;
  logic                       is_end;
  frame_t                     word_frame;
  logic                       in_frame_q;
  frame_t                     frame_q;
  logic   [             31:0] crc_q;
  logic                       bad_q;
  logic   [FrameWordsWidth:0] words_q;
  logic                       words_ok;
  logic                       crc_ok;
  logic                       ended_good;

  assign word_type = phy_data_i[TypeLsb+:8];
  assign is_start = phy_ctrl_i && word_type == TypeStart;
  assign is_end = phy_ctrl_i && word_type == TypeEnd;
  assign word_frame.seq = phy_data_i[SeqLsb+:SeqWidth];
  assign word_frame.bytes = bytes_t'(phy_data_i[CountLsb+:8]) + 1'b1;
  assign word_frame.first = phy_data_i[FirstBit];
  assign word_frame.last = phy_data_i[LastBit];

  assign words_ok = words_q == (FrameWordsWidth + 1)'(frame_words(frame_q.bytes));
  assign crc_ok = !CheckCrc || crc_q == phy_data_i[31:0];
  assign ended_good = phy_valid_i && in_frame_q && is_end && !bad_q && !phy_err_i && words_ok
                   && crc_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q <= 1'b0;
      frame_q    <= '0;
      crc_q      <= '0;
      bad_q      <= 1'b0;
      words_q    <= '0;
    end else begin
      if (phy_valid_i && phy_ctrl_i) begin
        in_frame_q <= is_start;
        frame_q    <= word_frame;
        crc_q      <= crc32_word(Crc32Init, phy_data_i);
        bad_q      <= phy_err_i;
        words_q    <= '0;
      end else if (phy_valid_i && in_frame_q) begin
        crc_q <= crc32_word(crc_q, phy_data_i);
        bad_q <= bad_q || phy_err_i;
        if (words_q <= (FrameWordsWidth + 1)'(MaxFrameWords)) begin
          words_q <= words_q + 1'b1;
        end
      end

      // A frame still open at link down is dropped.
      if (flush_i && !(phy_valid_i && is_start)) begin
        in_frame_q <= 1'b0;
      end
    end
  end

  // GOOD FRAMES NOT YET COMMITTED
  // Entry 0 is the newest. A commit takes the oldest entry with the next number
  // and drops every entry older than it.
  frame_t [   QueueDepth-1:0] entry_q;
  logic   [   QueueDepth-1:0] live_q;
  logic   [   QueueDepth-1:0] match;
  logic   [   QueueDepth-1:0] kept;
  logic                       found;
  logic   [QueueIdxWidth-1:0] hit;
  seq_t                       count_q;  // commits in this session

  for (genvar i = 0; i < QueueDepth; i++) begin : gen_match
    assign match[i] = live_q[i] && entry_q[i].seq == count_q && entry_q[i].bytes == commit_bytes_i
                   && entry_q[i].first == commit_first_i && entry_q[i].last == commit_last_i;
  end

  always_comb begin
    found = |match;
    hit   = '0;
    for (int i = 0; i < QueueDepth; i++) begin
      if (match[i]) begin
        hit = QueueIdxWidth'(i);
      end
    end
    kept = live_q;
    if (session_i || flush_i) begin
      kept = '0;
    end else if (commit_valid_i) begin
      for (int i = 0; i < QueueDepth; i++) begin
        if (i >= int'(hit)) begin
          kept[i] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      live_q  <= '0;
      count_q <= '0;
    end else begin
      if (ended_good) begin
        entry_q <= {entry_q[QueueDepth-2:0], frame_q};
        live_q  <= {kept[QueueDepth-2:0], !session_i && !flush_i};
      end else begin
        live_q <= kept;
      end
      if (session_i) begin
        count_q <= '0;
      end else if (commit_valid_i) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  // RECEIVE BUFFER CHARGE
  logic    [HeldWidth-1:0] held_q;
  credit_t                 commit_charge;

  assign commit_charge = frame_charge(commit_bytes_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + (commit_valid_i ? HeldWidth'(commit_charge) : '0)
              - (free_valid_i ? HeldWidth'(free_charge_i) : '0);
    end
  end

  // PROPERTIES
`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (commit_valid_i) begin
        commit_in_order : assert (found);
        commit_in_up : assert (state_i == LinkUp);
      end
      if (!session_i) begin
        expected_follows : assert (seq_t'(expected_seq_i - count_q) <= seq_t'(1));
      end
      charge_in_buffer : assert (held_q <= HeldWidth'(Cfg.BufWords));
    end
  end

  // Delivery frees the charge of frames it holds, one frame at a time.
  always_comb begin
    if (rst_ni && free_valid_i) begin
      assume (free_charge_i >= credit_t'(MinCharge) && free_charge_i <= credit_t'(MaxFrameWords)
              && HeldWidth'(free_charge_i) <= held_q);
    end
  end
`else
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); commit_in_order_a :
  assert property (commit_valid_i |-> found);
  commit_in_up_a :
  assert property (commit_valid_i |-> state_i == LinkUp);
  expected_follows_a :
  assert property (!session_i |-> seq_t'(expected_seq_i - count_q) <= seq_t'(1));
  charge_in_buffer_a :
  assert property (held_q <= HeldWidth'(Cfg.BufWords));
  free_held_a :
  assert property (free_valid_i |-> free_charge_i >= credit_t'(MinCharge)
                   && free_charge_i <= credit_t'(MaxFrameWords)
                   && HeldWidth'(free_charge_i) <= held_q);
`endif

endmodule
