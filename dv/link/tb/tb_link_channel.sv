// One direction of the PHY channel, a fixed delay line with fault injection.
module tb_link_channel
  import tb_link_pkg::*;
#(
    parameter int unsigned Latency = 64,  // cycles from the sender's handshake to the receiver's sample
    parameter int unsigned Stream = 1  // random stream, distinct per channel
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [63:0] in_data_i,
    input  logic        in_ctrl_i,
    input  logic        in_valid_i,
    output logic        in_ready_o,
    output logic [63:0] out_data_o,
    output logic        out_ctrl_o,
    output logic        out_err_o,
    output logic        out_valid_o
);

  localparam int unsigned Depth = Latency - 1;

  typedef struct {
    tb_word_kind_e kind;
    tb_fault_e     fault;
  } one_shot_t;

  // KNOBS
  int unsigned     ready_low_percent = 0;
  int unsigned     drop_ppm = 0;  // per million words
  int unsigned     corrupt_ppm = 0;
  int unsigned     ctrl_flip_ppm = 0;
  int unsigned     symbol_ppm = 0;
  int unsigned     frame_one_in = 0;  // corrupt one data frame in this many, 0 for none
  int unsigned     max_flips = 3;  // bits flipped by a corruption, 1 to this
  bit              faults_on = 1'b1;

  // STATISTICS
  longint unsigned words_in;
  longint unsigned words_out;
  longint unsigned words_dropped;
  longint unsigned words_corrupted;
  longint unsigned ctrl_flips;
  longint unsigned symbol_errors;
  longint unsigned frames_seen;
  longint unsigned frames_corrupted;
  longint unsigned one_shots_done;

  tb_link_rng      rng;
  one_shot_t       one_shots                                                            [    $];
  tb_phy_word_t    ring                                                                 [Depth];
  bit              ring_valid                                                           [Depth];
  int unsigned     slot;

  // Frame tracking at the input
  bit              in_frame;
  int unsigned     frame_position;
  int unsigned     frame_target;
  bit              frame_marked;

  // CONTROL
  task automatic fault_next(tb_word_kind_e kind, tb_fault_e fault);
    one_shots.push_back('{kind: kind, fault: fault});
  endtask

  function automatic void clear_faults();
    drop_ppm = 0;
    corrupt_ppm = 0;
    ctrl_flip_ppm = 0;
    symbol_ppm = 0;
    frame_one_in = 0;
    ready_low_percent = 0;
    one_shots = {};
  endfunction

  function automatic int unsigned pending_one_shots();
    return one_shots.size();
  endfunction

  // FAULTS
  function automatic logic [63:0] flip_bits(logic [63:0] data);
    int unsigned flips = rng.range(1, max_flips);
    int unsigned done = 0;
    logic [63:0] mask = '0;
    while (done < flips) begin
      int unsigned bit_index = rng.range(0, 63);
      if (!mask[bit_index]) begin
        mask[bit_index] = 1'b1;
        done++;
      end
    end
    return data ^ mask;
  endfunction

  function automatic void apply_fault(tb_fault_e fault, inout tb_phy_word_t word,
                                      inout bit dropped);
    case (fault)
      FaultDrop: begin
        dropped = 1'b1;
        words_dropped++;
      end
      FaultCorrupt: begin
        word.data = flip_bits(word.data);
        words_corrupted++;
      end
      FaultCtrlFlip: begin
        word.ctrl = !word.ctrl;
        ctrl_flips++;
      end
      default: begin
        word.err = 1'b1;
        if (rng.chance(50)) word.data = flip_bits(word.data);
        symbol_errors++;
      end
    endcase
  endfunction

  function automatic void pass_word(input tb_phy_word_t sent, output tb_phy_word_t word,
                                    output bit dropped);
    tb_word_kind_e kind = word_kind(sent.ctrl, sent.data);
    word = sent;
    dropped = 1'b0;

    // Scripted faults first
    foreach (one_shots[i]) begin
      if (one_shots[i].kind == kind) begin
        apply_fault(one_shots[i].fault, word, dropped);
        one_shots.delete(i);
        one_shots_done++;
        break;
      end
    end

    // Frame position, as sent
    if (kind == KindStart) begin
      int unsigned frame_words = 2 + (int'(sent.data[47:40]) + 1 + 7) / 8;
      in_frame = 1'b1;
      frame_position = 0;
      frames_seen++;
      frame_marked = faults_on && rng.one_in(frame_one_in);
      frame_target = rng.range(0, frame_words - 1);
    end
    if (in_frame && frame_marked && frame_position == frame_target) begin
      word.data = flip_bits(word.data);
      frames_corrupted++;
    end
    if (in_frame) frame_position++;
    if (kind != KindStart && kind != KindPayload) in_frame = 1'b0;

    // Random word faults
    if (faults_on) begin
      if (rng.per_million(ctrl_flip_ppm)) apply_fault(FaultCtrlFlip, word, dropped);
      if (rng.per_million(corrupt_ppm)) apply_fault(FaultCorrupt, word, dropped);
      if (rng.per_million(symbol_ppm)) apply_fault(FaultSymbol, word, dropped);
      if (rng.per_million(drop_ppm)) apply_fault(FaultDrop, word, dropped);
    end
  endfunction

  // DELAY LINE
  initial begin
    automatic int unsigned seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    rng = new(seed, 1000 + Stream);
    words_in = 0;
    words_out = 0;
    words_dropped = 0;
    words_corrupted = 0;
    ctrl_flips = 0;
    symbol_errors = 0;
    frames_seen = 0;
    frames_corrupted = 0;
    one_shots_done = 0;
    frame_marked = 1'b0;
  end

  // Outputs change at the falling edge, so that every simulator samples them
  // a whole cycle after they were decided.
  tb_phy_word_t next_out;
  bit           next_out_valid;
  bit           next_ready;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Depth; i++) ring_valid[i] = 1'b0;
      slot = 0;
      in_frame = 1'b0;
      next_out_valid = 1'b0;
      next_ready = 1'b0;
    end else begin
      tb_phy_word_t word;
      bit dropped;

      next_out = ring[slot];
      next_out_valid = ring_valid[slot];
      if (ring_valid[slot]) words_out++;

      ring_valid[slot] = 1'b0;
      if (in_valid_i && in_ready_o) begin
        words_in++;
        pass_word('{ctrl: in_ctrl_i, err: 1'b0, data: in_data_i}, word, dropped);
        ring[slot] = word;
        ring_valid[slot] = !dropped;
      end
      slot = slot + 1 == Depth ? 0 : slot + 1;

      next_ready = !rng.chance(ready_low_percent);
    end
  end

  always @(negedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_ready_o  <= 1'b0;
      out_valid_o <= 1'b0;
      out_data_o  <= '0;
      out_ctrl_o  <= 1'b0;
      out_err_o   <= 1'b0;
    end else begin
      in_ready_o  <= next_ready;
      out_valid_o <= next_out_valid;
      out_data_o  <= next_out.data;
      out_ctrl_o  <= next_out.ctrl;
      out_err_o   <= next_out.err;
    end
  end

  // ASSERTIONS
  initial
    assert (Latency >= 2)
    else $fatal(1, "channel latency must be at least 2");

  a_input_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(in_valid_i));
  a_input_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_data_i
  ) && $stable(
      in_ctrl_i
  ));

endmodule
