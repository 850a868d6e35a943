// Ownership of replay buffer words between the framer, the sender and the acknowledgments.
module mo_link_fv_replay_check
  import mo_link_pkg::*;
#(
    parameter mo_link_cfg_t Cfg = MoLinkDefaultCfg,
    parameter int unsigned NumWatched = 1,  // buffer words followed
    localparam int unsigned BufAddrWidth = $clog2(Cfg.BufWords)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic session_i,
    input logic flush_i,
    input logic session_afc_i,

    input logic [NumWatched-1:0][BufAddrWidth-1:0] watch_i,

    // Framer
    input logic                      wr_i,
    input logic   [BufAddrWidth-1:0] wr_addr_i,
    input logic                      push_valid_i,
    input logic                      push_ready_i,
    input logic   [BufAddrWidth-1:0] push_addr_i,
    input bytes_t                    push_bytes_i,
    input logic                      rewind_i,  // open frame taken back
    input logic   [BufAddrWidth-1:0] rewind_addr_i,
    input frame_words_t              rewind_words_i,

    // Sender
    input logic                            free_valid_i,
    input frame_words_t                    free_words_i,
    input logic                            rd_i,
    input logic         [BufAddrWidth-1:0] rd_addr_i,
    input rx_ctrl_t                        rx_ctrl_i,
    input logic         [   WordWidth-1:0] phy_data_i,
    input logic                            phy_ctrl_i,
    input logic                            phy_valid_i,
    input logic                            phy_ready_i
);

  // FRAMES OF THE SESSION
  // Frames are pushed, sent and freed in number order, so three counts place
  // them. The acknowledged count runs ahead of the freed one by the frames that
  // a session AFC inside the window has covered.
  logic push_fire;
  logic waiting_q;
  logic live_q;  // from a session start to the next link down
  logic new_frame;
  seq_t push_count_q;
  seq_t sent_count_q;
  seq_t free_count_q;
  seq_t acked_q;  // frames beyond the freed ones that an AFC covered
  seq_t sent_now;
  seq_t afc_reach;
  seq_t acked;

  assign push_fire = push_valid_i && push_ready_i;
  // The frame that the sender finishes after link down belongs to the old session.
  assign new_frame = live_q && phy_valid_i && !waiting_q && phy_ctrl_i
                  && phy_data_i[TypeLsb+:8] == TypeStart
                  && phy_data_i[SeqLsb+:SeqWidth] == sent_count_q;
  assign sent_now = sent_count_q + seq_t'(new_frame);

  // An AFC naming a covers the frames up to a, and counts only when a lies from
  // the oldest frame held less one to the newest frame sent.
  assign afc_reach = rx_ctrl_i.seq + 1'b1 - free_count_q;

  always_comb begin
    acked = acked_q;
    if (rx_ctrl_i.afc && session_afc_i && afc_reach <= seq_t'(sent_now - free_count_q)
        && afc_reach > acked_q) begin
      acked = afc_reach;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q    <= 1'b0;
      live_q       <= 1'b0;
      push_count_q <= '0;
      sent_count_q <= '0;
      free_count_q <= '0;
      acked_q      <= '0;
    end else begin
      waiting_q <= phy_valid_i && !phy_ready_i;
      if (session_i) begin
        live_q <= 1'b1;
      end else if (flush_i) begin
        live_q <= 1'b0;
      end
      if (session_i || flush_i) begin
        push_count_q <= '0;
        sent_count_q <= '0;
        free_count_q <= '0;
        acked_q      <= '0;
      end else begin
        push_count_q <= push_count_q + seq_t'(push_fire);
        sent_count_q <= sent_now;
        free_count_q <= free_count_q + seq_t'(free_valid_i);
        acked_q      <= acked - seq_t'(free_valid_i && acked != '0);
      end
    end
  end

  // WATCHED WORDS
  // A word is written by the framer, held once its frame is pushed, and free
  // again when that frame is freed or, still unpushed, taken back with its
  // open frame. At link down the words in use are released.
  // They may be read to finish the frame on the PHY, and they are free from the
  // next session on.
  typedef enum logic [1:0] {
    WordFree,
    WordWritten,
    WordHeld,
    WordReleased
  } word_state_e;

  word_state_e  [NumWatched-1:0] word_q;
  seq_t         [NumWatched-1:0] frame_q;  // push count of the frame holding the word
  frame_words_t [NumWatched-1:0] size_q;
  logic         [NumWatched-1:0] write_bad;
  logic         [NumWatched-1:0] push_bad;
  logic         [NumWatched-1:0] read_bad;
  logic         [NumWatched-1:0] size_bad;

  for (genvar w = 0; w < NumWatched; w++) begin : gen_word
    logic                    written;
    logic                    covered;
    logic                    freed;
    logic                    unpushed;
    logic                    held;
    logic                    released;
    logic                    taken_back;
    logic [BufAddrWidth-1:0] offset;
    logic [BufAddrWidth-1:0] rewind_offset;

    assign unpushed = word_q[w] == WordWritten;
    assign held = word_q[w] == WordHeld;
    assign released = word_q[w] == WordReleased;

    assign offset = watch_i[w] - push_addr_i;
    assign written = wr_i && wr_addr_i == watch_i[w];
    assign covered = push_fire && 32'(offset) < 32'(frame_words(push_bytes_i));
    assign freed = free_valid_i && held && frame_q[w] == free_count_q;
    assign rewind_offset = watch_i[w] - rewind_addr_i;
    assign taken_back = rewind_i && unpushed && 32'(rewind_offset) < 32'(rewind_words_i);

    assign write_bad[w] = written && word_q[w] != WordFree && !released;
    assign push_bad[w] = covered && !unpushed && !written;
    assign read_bad[w] = rd_i && rd_addr_i == watch_i[w] && !held && !released;
    assign size_bad[w] = freed && free_words_i != size_q[w];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        word_q[w]  <= WordFree;
        frame_q[w] <= '0;
        size_q[w]  <= '0;
      end else if (flush_i) begin
        if (word_q[w] != WordFree || written) begin
          word_q[w] <= WordReleased;
        end
      end else if (session_i && word_q[w] == WordReleased && !written) begin
        word_q[w] <= WordFree;
      end else if (covered) begin
        word_q[w]  <= WordHeld;
        frame_q[w] <= push_count_q;
        size_q[w]  <= frame_words(push_bytes_i);
      end else if (written) begin
        word_q[w] <= WordWritten;
      end else if (freed || taken_back) begin
        word_q[w] <= WordFree;
      end
    end
  end

  // PROPERTIES
`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      write_only_free : assert (write_bad == '0);
      push_only_written : assert (push_bad == '0);
      read_only_held : assert (read_bad == '0);
      free_size : assert (size_bad == '0);
      if (free_valid_i) begin
        free_only_held : assert (free_count_q != push_count_q);
        free_only_acked : assert (acked != '0);
      end
      if (new_frame) begin
        send_only_pushed : assert (sent_count_q != push_count_q);
      end
    end
  end

`else
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); write_only_free_a :
  assert property (write_bad == '0);
  push_only_written_a :
  assert property (push_bad == '0);
  read_only_held_a :
  assert property (read_bad == '0);
  free_size_a :
  assert property (size_bad == '0);
  free_only_held_a :
  assert property (free_valid_i |-> free_count_q != push_count_q);
  free_only_acked_a :
  assert property (free_valid_i |-> acked != '0);
  send_only_pushed_a :
  assert property (new_frame |-> sent_count_q != push_count_q);
`endif

endmodule
