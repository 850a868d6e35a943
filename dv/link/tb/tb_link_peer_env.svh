// RUN CONTROL
longint unsigned cycle = 0;
int unsigned errors = 0;
int unsigned checks = 0;
string test_name = "";
int unsigned seed = 1;
longint unsigned watchdog_cycles = 3_000_000;
bit verbose = 1'b0;  // log every control word both ways
longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

localparam int KindStart = 0;
localparam int KindPayload = 1;
localparam int KindEnd = 2;
localparam int KindAfc = 3;
localparam int KindNac = 4;
localparam int KindInit = 5;
localparam int KindOther = 6;
localparam int NumKinds = 7;

localparam int FaultNone = 0;
localparam int FaultDrop = 1;
localparam int FaultFlip = 2;
localparam int FaultSymbol = 3;

localparam int PeerDown = 0;
localparam int PeerInit = 1;
localparam int PeerUp = 2;

localparam int DutReset = 0;  // no INIT seen since reset
localparam int DutInitUnheard = 1;
localparam int DutInitHeard = 2;
localparam int DutUp = 3;

localparam int BufWords = 512;

// THE BLOCK SEEN FROM THE PEER
// Session of the block's transmit side, restarted at each first INIT of an Init phase
int dut_phase = DutReset;
bit dut_init_seen;
int dut_phase_number;  // Init phase of the block, 0 after reset
int dut_kept_phase = -1;  // peer phase the block should echo, -1 before it hears one
int dut_kept_phase_before = -1;
longint unsigned dut_kept_phase_cycle;
int dut_last_init_echo = -1;
int dut_last_afc_echo = -1;
int dut_next_new;  // sequence number of its next new frame
int dut_oldest;  // oldest frame it has not had acknowledged, as far as it was told
int dut_charged;
tb_link_peer_frame dut_frames[int];  // copies for the replay check
int dut_packet_offset;  // bytes of the current packet seen in new frames
int dut_max_payload = 256;
int dut_buf_size_seen;
bit dut_in_replay;
int dut_last_seq;
longint unsigned dut_last_init_cycle;
longint unsigned dut_last_nac_cycle;
longint unsigned dut_last_afc_cycle;
longint unsigned dut_first_afc_cycle;  // first AFC of the session, the one on going up
longint unsigned dut_last_replay_cycle;
int dut_init_timer = 1024;
int dut_nac_timer = 512;
bit check_init_period = 1'b1;
bit check_nac_period = 1'b1;
int dut_sessions;

bit afc_limit_seen;
int dut_charge_given;  // credit words of intact in-order frames given to the block
int charge_of_last_start;
int seq_log[$];  // frame numbers sent by the block, for replay order checks
int start_log_seq[$];
longint unsigned start_log_cycle[$];
int afc_log[$];  // acknowledged numbers of the block's AFCs
longint unsigned nac_driven_cycle;
longint unsigned end_driven_cycle;
int up_rx_beat_budget = -1;  // beats the upper side still takes, -1 for no limit
int last_cut_bytes;
int peer_new_frame_limit = 1_000_000;

// Counts taken at the PHY transmit port since the block's reset
int seen_new_frames;
int seen_replayed_frames;
int seen_replays;
int seen_afcs;
int seen_nacs;
int seen_inits;
int seen_inits_heard;
int seen_words;
longint unsigned tx_start_cycle;
longint unsigned oldest_moved_cycle;

// Last values the block gave out
int dut_last_ack;
int dut_last_limit;
bit dut_limit_seen;
int dut_last_nac;
bit dut_nac_seen;

// Frame being received from the block
bit tx_in_frame;
bit tx_frame_lost;
bit tx_frame_bad;
bit [63:0] tx_start;
tb_link_peer_frame tx_frame;

// PEER LINK END
bit peer_auto = 1'b1;
int peer_state = PeerDown;
bit peer_heard;
int peer_phase;  // own Init phase, stepped at every peer_start
int peer_echo;  // phase of the block kept by the peer
bit peer_init_sent;
int peer_init_period = 600;
longint unsigned peer_init_due;
int peer_buf_size = BufWords;

// Peer receive side, frames from the block
int peer_expected;
int peer_committed_charge;
int peer_commits_unreported;
int peer_afc_frames = 1;
int peer_afc_refresh = 1000;
longint unsigned peer_last_afc_cycle;
bit peer_nac_outstanding;
bit peer_nac_enable = 1'b1;
int peer_nac_period = 512;
longint unsigned peer_last_nac_cycle;
bit peer_limit_hold;  // advertise peer_limit_value instead of the real limit
bit peer_limit_sent;
int peer_last_limit;
int peer_limit_value;
bit peer_afc_enable = 1'b1;
byte unsigned peer_packet[$];
int peer_packets_received;
int peer_duplicates;
int peer_frames_committed;

// Peer transmit side, frames to the block
tb_link_peer_packet peer_tx_queue[$];
tb_link_peer_frame peer_table[$];  // from the oldest unacknowledged frame
int peer_oldest;
int peer_sent_count;  // frames of the table sent at least once
int peer_cursor;  // next frame of the table to send
int peer_credit_limit;
bit peer_have_limit;
int peer_charged;
int peer_max_payload = 256;
int peer_replay_period = 1500;
bit peer_replay_enable = 1'b1;
longint unsigned peer_progress_cycle;
bit peer_ignore_credit;
int peer_frames_sent;
int peer_frames_replayed;
int peer_afcs_taken;
int peer_nacs_taken;


function automatic void check(bit condition, string what);
  checks++;
  if (!condition) begin
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
  end
endfunction

function automatic void note(string what);
  $display("NOTE cycle %0d: %s", cycle, what);
endfunction

function automatic int unsigned rand_u32();
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state[47:16];
endfunction

function automatic int rand_range(int low, int high);
  if (high <= low) return low;
  return low + int'(rand_u32() % (high - low + 1));
endfunction

function automatic bit chance(int unsigned percent);
  return (rand_u32() % 100) < percent;
endfunction

function automatic int seq_diff(int a, int b);
  return (a - b) & 8'hFF;
endfunction

function automatic int credit_diff(int a, int b);
  return (a - b) & 16'hFFFF;
endfunction

task automatic wait_cycles(int count);
  repeat (count) @(posedge clk);
endtask

// CODEC WRAPPERS
function automatic bit [63:0] make_start(int seq, int count, bit first, bit last);
  return tb_link_pkg::start_word(8'(seq), count, first, last);
endfunction

function automatic bit [31:0] frame_crc(bit [63:0] start, bit [63:0] payload[$]);
  logic [63:0] words[$];
  foreach (payload[i]) words.push_back(payload[i]);
  return tb_link_pkg::crc32_of_frame(start, words);
endfunction

function automatic bit [63:0] make_end(bit [63:0] start, bit [63:0] payload[$]);
  return tb_link_pkg::end_word(frame_crc(start, payload));
endfunction

function automatic bit [63:0] make_afc(int seq, int limit, int echo = -1);
  return tb_link_pkg::afc_word(8'(seq), 16'(limit), 8'(echo < 0 ? peer_echo : echo));
endfunction

function automatic bit [63:0] make_nac(int seq);
  return tb_link_pkg::nac_word(8'(seq));
endfunction

function automatic bit [63:0] make_init(int buf_size, bit heard, int phase = -1, int echo = -1);
  return tb_link_pkg::init_word(16'(buf_size), heard, 8'(phase < 0 ? peer_phase : phase),
                                8'(echo < 0 ? peer_echo : echo));
endfunction

function automatic bit ctrl_crc_good(bit [63:0] word);
  return word[15:0] == tb_link_pkg::crc16_of(word);
endfunction

function automatic int word_kind(bit [63:0] data, bit ctrl);
  return int'(tb_link_pkg::word_kind(ctrl, data));
endfunction

function automatic string kind_name(int kind);
  case (kind)
    KindStart: return "start";
    KindPayload: return "payload";
    KindEnd: return "end";
    KindAfc: return "AFC";
    KindNac: return "NAC";
    KindInit: return "INIT";
    default: return "other";
  endcase
endfunction

// REGISTER PORT
task automatic axil_write(bit [11:0] address, bit [31:0] value, bit [3:0] strobe = 4'hF,
                          bit now = 1'b0);
  bit aw_done = 1'b0;
  bit w_done = 1'b0;
  bit b_done = 1'b0;
  int unsigned waited = 0;
  if (!now) @(negedge clk);
  axil_req.aw.addr  = address;
  axil_req.aw.prot  = 3'b000;
  axil_req.w.data   = value;
  axil_req.w.strb   = strobe;
  axil_req.aw_valid = 1'b1;
  axil_req.w_valid  = 1'b1;
  axil_req.b_ready  = 1'b1;
  while (!b_done) begin
    @(posedge clk);
    if (axil_req.aw_valid && axil_rsp.aw_ready) aw_done = 1'b1;
    if (axil_req.w_valid && axil_rsp.w_ready) w_done = 1'b1;
    if (axil_rsp.b_valid) begin
      check(aw_done && w_done, $sformatf(
            "write 0x%03x answered before its address and data", address));
      check(axil_rsp.b_resp == 2'b00, $sformatf(
            "write 0x%03x response %0d", address, axil_rsp.b_resp));
      b_done = 1'b1;
    end
    @(negedge clk);
    axil_req.aw_valid = !aw_done;
    axil_req.w_valid  = !w_done;
    waited++;
    if (waited > 1000) begin
      check(1'b0, $sformatf("write 0x%03x not answered", address));
      break;
    end
  end
  axil_req.aw_valid = 1'b0;
  axil_req.w_valid  = 1'b0;
  axil_req.b_ready  = 1'b0;
endtask

task automatic axil_read(bit [11:0] address, output bit [31:0] value, input bit now = 1'b0);
  bit ar_done = 1'b0;
  bit r_done = 1'b0;
  int unsigned waited = 0;
  value = '0;
  if (!now) @(negedge clk);
  axil_req.ar.addr  = address;
  axil_req.ar.prot  = 3'b000;
  axil_req.ar_valid = 1'b1;
  axil_req.r_ready  = 1'b1;
  while (!r_done) begin
    @(posedge clk);
    if (axil_req.ar_valid && axil_rsp.ar_ready) ar_done = 1'b1;
    if (axil_rsp.r_valid) begin
      check(ar_done, $sformatf("read 0x%03x answered before its address", address));
      check(axil_rsp.r_resp == 2'b00, $sformatf("read 0x%03x response %0d", address, axil_rsp.r_resp
            ));
      value  = axil_rsp.r_data;
      r_done = 1'b1;
    end
    @(negedge clk);
    axil_req.ar_valid = !ar_done;
    waited++;
    if (waited > 1000) begin
      check(1'b0, $sformatf("read 0x%03x not answered", address));
      break;
    end
  end
  axil_req.ar_valid = 1'b0;
  axil_req.r_ready  = 1'b0;
endtask

// Tests queue their accesses for one process that owns the port. Verilator inlines
// every task that waits into its caller, and the queue keeps each call site small.
typedef struct packed {
  bit write;
  bit [11:0] address;
  bit [31:0] data;
  bit [3:0] strobe;
  int ticket;
} reg_request_t;

reg_request_t reg_requests[$];
bit [31:0] reg_results[int];
int reg_issued = 0;
int reg_done = 0;

always begin : register_port
  reg_request_t request;
  bit [31:0] value;
  @(negedge clk);
  if (reg_requests.size() > 0) begin
    request = reg_requests.pop_front();
    value   = '0;
    if (request.write) axil_write(request.address, request.data, request.strobe, 1'b1);
    else axil_read(request.address, value, 1'b1);
    reg_results[request.ticket] = value;
    reg_done++;
  end
end

task automatic reg_access(bit write, bit [11:0] address, bit [31:0] data, bit [3:0] strobe,
                          output bit [31:0] value);
  int ticket = reg_issued++;
  reg_requests.push_back('{write, address, data, strobe, ticket});
  while (reg_done <= ticket) @(posedge clk);
  value = reg_results[ticket];
  reg_results.delete(ticket);
endtask

task automatic reg_write(bit [11:0] address, bit [31:0] value, bit [3:0] strobe = 4'hF);
  bit [31:0] unused;
  reg_access(1'b1, address, value, strobe, unused);
endtask

task automatic reg_read(bit [11:0] address, output bit [31:0] value);
  reg_access(1'b0, address, '0, 4'hF, value);
endtask

// These start at once, so a caller right after reset hits the first cycle.
task automatic reg_read_now(bit [11:0] address, output bit [31:0] value);
  axil_read(address, value, 1'b1);
endtask

task automatic reg_write_now(bit [11:0] address, bit [31:0] value);
  axil_write(address, value, 4'hF, 1'b1);
endtask

task automatic reg_expect(bit [11:0] address, bit [31:0] expected, bit [31:0] mask = '1,
                          string what = "");
  bit [31:0] value;
  reg_read(address, value);
  check((value & mask) == (expected & mask), $sformatf(
        "register 0x%03x %s reads 0x%08x, expected 0x%08x (mask 0x%08x)",
        address,
        what,
        value,
        expected,
        mask
        ));
endtask

task automatic read_counter(int index, output bit [31:0] value);
  reg_read(12'(RegCounterBase + 4 * index), value);
endtask

task automatic counter_expect(int index, int unsigned expected, string what);
  bit [31:0] value;
  read_counter(index, value);
  check(value == expected, $sformatf("counter %s reads %0d, expected %0d", what, value, expected));
endtask

task automatic counter_range(int index, int unsigned low, int unsigned high, string what);
  bit [31:0] value;
  read_counter(index, value);
  check(value >= low && value <= high, $sformatf(
        "counter %s reads %0d, expected %0d to %0d", what, value, low, high));
endtask

task automatic read_status(output int state, output int cause, output int unacked,
                           output int table_count, output int no_progress);
  bit [31:0] value;
  reg_read(RegStatus, value);
  state = value[1:0];
  cause = value[6:4];
  unacked = value[15:8];
  table_count = value[23:16];
  no_progress = value[27:24];
endtask

task automatic state_expect(int state, int cause = -1, string what = "");
  int seen_state, seen_cause, unacked, table_count, no_progress;
  read_status(seen_state, seen_cause, unacked, table_count, no_progress);
  check(seen_state == state, $sformatf(
        "%s STATUS.STATE is %0d, expected %0d", what, seen_state, state));
  if (cause >= 0)
    check(seen_cause == cause, $sformatf(
          "%s STATUS.DOWN_CAUSE is %0d, expected %0d", what, seen_cause, cause));
endtask

task automatic wait_state(int state, int limit, string what);
  int seen_state, cause, unacked, table_count, no_progress;
  int waited = 0;
  forever begin
    read_status(seen_state, cause, unacked, table_count, no_progress);
    if (seen_state == state) break;
    waited += 10;
    if (waited > limit) begin
      check(1'b0, $sformatf(
            "%s: link state %0d, not %0d after %0d cycles", what, seen_state, state, limit));
      break;
    end
    wait_cycles(8);
  end
endtask

// CLOCK AND RESET
logic dut_reset_n = 1'b1;
assign rst_n = dut_reset_n;

always @(posedge clk) begin
  cycle <= cycle + 1;
  if (cycle > watchdog_cycles) begin
    $display("ERROR cycle %0d: watchdog, test %s did not finish", cycle, test_name);
    $display("TEST FAILED %s", test_name);
    $fatal(1, "watchdog");
  end
end

// PEER WORDS INTO THE BLOCK
tb_link_peer_word rx_queue[$];
int unsigned link_latency = 16;
longint unsigned last_wire_cycle;
int unsigned rx_gap_percent = 0;
int fault_action[NumKinds];
int fault_skip[NumKinds];
int fault_bit[NumKinds];
int lose_action[NumKinds];  // words of the block the peer does not take
int lose_skip[NumKinds];
bit lose_afcs;  // the peer takes no AFC of the block

// What the block has been given, since its last reset
int driven_good[NumKinds];
int driven_faulted[NumKinds];
bit afc_driven_in_session;  // an AFC echoing the phase reached the block after its first INIT
bit init_driven_after_dut_init;
bit up_word_driven;  // INIT with the flag or AFC echoing the phase, after the peer was heard
int driven_limit;  // highest credit limit given to the block in its session
int driven_good_frames;  // frames of the peer's session given intact, any order

function automatic void fault_next(int kind, int action, int skip = 0, int bit_index = 50);
  fault_action[kind] = action;
  fault_skip[kind] = skip;
  fault_bit[kind] = bit_index;
endfunction

function automatic void lose_next(int kind, int skip = 0);
  lose_action[kind] = FaultDrop;
  lose_skip[kind]   = skip;
endfunction

function automatic void push_word(bit [63:0] data, bit ctrl, bit err = 1'b0);
  tb_link_peer_word word = new;
  word.data = data;
  word.ctrl = ctrl;
  word.err = err;
  word.kind = word_kind(data, ctrl);
  // Words leave the peer one a cycle and then spend link_latency cycles in the channel.
  last_wire_cycle = (last_wire_cycle >= cycle) ? last_wire_cycle + 1 : cycle;
  word.due = last_wire_cycle + link_latency;
  if (fault_action[word.kind] != FaultNone) begin
    if (fault_skip[word.kind] > 0) fault_skip[word.kind]--;
    else begin
      case (fault_action[word.kind])
        FaultDrop: begin
          note($sformatf("peer drops a %s word", kind_name(word.kind)));
          fault_action[word.kind] = FaultNone;
          return;
        end
        FaultFlip: word.data[fault_bit[word.kind]] = !word.data[fault_bit[word.kind]];
        FaultSymbol: word.err = 1'b1;
        default: ;
      endcase
      note($sformatf("peer corrupts a %s word", kind_name(word.kind)));
      word.faulted = 1'b1;
      fault_action[word.kind] = FaultNone;
    end
  end
  rx_queue.push_back(word);
endfunction

// Words that belong to one frame go out together.
function automatic void push_frame(tb_link_peer_frame frame);
  bit [63:0] start = make_start(frame.seq, frame.count, frame.first, frame.last);
  push_word(start, 1'b1);
  foreach (frame.payload[i]) push_word(frame.payload[i], 1'b0);
  push_word(make_end(start, frame.payload), 1'b1);
endfunction

logic [63:0] phy_rx_data = '0;
logic phy_rx_ctrl = 1'b0;
logic phy_rx_err = 1'b0;
logic phy_rx_valid = 1'b0;
bit rx_in_frame = 1'b0;
bit rx_frame_faulted = 1'b0;

always @(negedge clk) begin : drive_rx
  tb_link_peer_word word;
  phy_rx_valid = 1'b0;
  phy_rx_data  = 64'hx;
  phy_rx_ctrl  = 1'bx;
  phy_rx_err   = 1'bx;
  if (rx_queue.size() > 0 && rx_queue[0].due <= cycle && !(rx_gap_percent != 0 && !rx_in_frame
                                                             && chance(
          rx_gap_percent
      ))) begin
    word = rx_queue.pop_front();
    phy_rx_valid = 1'b1;
    phy_rx_data = word.data;
    phy_rx_ctrl = word.ctrl;
    phy_rx_err = word.err;
    note_driven(word);
  end
end

function automatic void note_driven(tb_link_peer_word word);
  bit good = !word.faulted && !word.err && (!word.ctrl || word.kind == KindStart
                                              || word.kind == KindEnd || ctrl_crc_good(
      word.data
  ));
  if (!dut_reset_n) return;
  if (verbose)
    note($sformatf(
         "into the block: %s 0x%016x%s", kind_name(word.kind), word.data, good ? "" : " (bad)"));
  if (good) driven_good[word.kind]++;
  else driven_faulted[word.kind]++;
  case (word.kind)
    KindStart: begin
      rx_in_frame = 1'b1;
      rx_frame_faulted = !good;
    end
    KindPayload: if (!good) rx_frame_faulted = 1'b1;
    KindEnd: begin
      if (good && !rx_frame_faulted) driven_good_frames++;
      rx_in_frame = 1'b0;
      end_driven_cycle = cycle;
    end
    KindAfc:
    if (good && word.data[23:16] == 8'(dut_phase_number)) begin
      if (init_driven_after_dut_init) up_word_driven = 1'b1;
      if (seq_diff(word.data[55:48] + 1, dut_oldest) <= seq_diff(dut_next_new, dut_oldest)) begin
        if (((word.data[55:48] + 1) & 8'hFF) != dut_oldest) oldest_moved_cycle = cycle;
        dut_oldest = (word.data[55:48] + 1) & 8'hFF;
      end
      if (dut_phase == DutInitHeard || dut_phase == DutUp || init_driven_after_dut_init)
        afc_driven_in_session = 1'b1;
      if (!afc_limit_seen || credit_diff(word.data[47:32], driven_limit) < 16'h8000)
        driven_limit = word.data[47:32];
      afc_limit_seen = 1'b1;
    end
    KindInit:
    if (good && dut_init_seen) begin
      init_driven_after_dut_init = 1'b1;
      if (dut_phase != DutUp && word.data[31:24] != dut_kept_phase) begin
        dut_kept_phase_before = dut_kept_phase;
        dut_kept_phase = word.data[31:24];
        dut_kept_phase_cycle = cycle;
      end
      if (word.data[39] && word.data[23:16] == 8'(dut_phase_number)) up_word_driven = 1'b1;
    end
    KindNac: if (good) nac_driven_cycle = cycle;
    default: ;
  endcase
endfunction

// PHY TRANSMIT STALLS
int unsigned phy_tx_stall_percent = 0;
bit phy_tx_hold = 1'b0;
logic phy_tx_ready = 1'b1;

always @(negedge clk)
  phy_tx_ready = !phy_tx_hold && !(phy_tx_stall_percent != 0 && chance(
    phy_tx_stall_percent
  ));

// ENGINE RUN SIGNAL
// A reset of the engine is seen only through its run output and its two streams.
logic engine_run = 1'b1;  // to up_run_i
bit engine_idle = 1'b0;  // engine in reset or in the first cycle after it
bit engine_reset_request;
int engine_reset_length = 3;
int engine_quiet = 0;
int engine_cut_beat = 0;  // reset the engine once this beat of a packet is taken
int engine_resets = 0;
int peer_cut_pending = 0;  // packets cut on the way to the peer, ended by its next first frame

// UPPER TRANSMIT SOURCE
tb_link_peer_packet up_tx_queue[$];  // still to offer
tb_link_peer_packet dut_tx_expect[$];  // taken whole, due at the peer in order
int unsigned up_tx_gap_percent = 0;
bit up_tx_odd_keep = 1'b0;
int up_tx_offset = 0;  // next byte of the head packet
int up_tx_packets_taken = 0;
longint unsigned dut_session_cycle = 0;
logic [63:0] up_tx_data = '0;
logic [7:0] up_tx_keep = '0;
logic up_tx_last = 1'b0;
logic up_tx_valid = 1'b0;
int next_packet_id = 0;

function automatic tb_link_peer_packet make_packet(int length);
  tb_link_peer_packet packet = new;
  packet.id = next_packet_id++;
  for (int i = 0; i < length; i++) packet.bytes.push_back(8'(rand_u32()));
  return packet;
endfunction

function automatic void dut_send(int length);
  up_tx_queue.push_back(make_packet(length));
endfunction

function automatic void set_beat(tb_link_peer_packet packet, int offset);
  int left = packet.bytes.size() - offset;
  up_tx_data = '0;
  for (int i = 0; i < 8 && i < left; i++) up_tx_data[8*i+:8] = packet.bytes[offset+i];
  up_tx_last = left <= 8;
  up_tx_keep = (left >= 8) ? 8'hFF : 8'((1 << left) - 1);

  // Keep is ignored before the last beat, and a last keep of zero carries eight bytes.
  if (up_tx_odd_keep && left > 8) up_tx_keep = 8'(packet.id * 29 + offset * 7 + 3);
  if (up_tx_odd_keep && left == 8 && packet.id % 2 == 1) up_tx_keep = 8'h00;
endfunction

always @(posedge clk) begin : take_tx
  tb_link_peer_packet packet;
  if (dut_reset_n && up_tx_valid && up_tx_ready) begin
    packet = up_tx_queue[0];
    // A frame can leave before its packet is taken whole.
    if (up_tx_offset == 0) begin
      packet.first_cycle = cycle;
      dut_tx_expect.push_back(packet);
    end
    up_tx_offset += 8;
    if (up_tx_offset >= packet.bytes.size()) begin
      void'(up_tx_queue.pop_front());
      up_tx_offset = 0;
      up_tx_packets_taken++;
    end else if (engine_cut_beat > 0 && up_tx_offset == 8 * engine_cut_beat) begin
      engine_cut_beat = 0;
      engine_reset_request = 1'b1;
    end
  end
end

function automatic void drive_up_tx();
  if (!engine_idle && up_tx_queue.size() > 0
      && !(up_tx_gap_percent != 0 && chance(up_tx_gap_percent))) begin
    set_beat(up_tx_queue[0], up_tx_offset);
    up_tx_valid = 1'b1;
  end else if (!engine_idle && up_tx_valid && !up_tx_ready && up_tx_queue.size() > 0) begin
    set_beat(up_tx_queue[0], up_tx_offset);
  end else begin
    up_tx_valid = 1'b0;
    up_tx_data  = 64'hx;
    up_tx_keep  = 8'hx;
    up_tx_last  = 1'bx;
  end
endfunction

// UPPER RECEIVE SINK
tb_link_peer_packet up_rx_expect[$];  // sent by the peer, due upstream in order
byte unsigned up_rx_current[$];
int up_rx_packets = 0;
int up_rx_cut_packets = 0;
int up_rx_ended_packets = 0;  // ended by a reset of the engine
int up_rx_cuts_allowed = 0;  // cut beats that the test expects without a link down
int up_rx_lost = 0;
int unsigned up_rx_stall_percent = 0;
bit up_rx_hold = 1'b0;
bit allow_loss = 1'b0;  // a link down in the test may lose packets
logic up_rx_ready = 1'b1;

function automatic void drive_up_rx_ready();
  up_rx_ready = !engine_idle && !up_rx_hold && up_rx_beat_budget != 0
      && !(up_rx_stall_percent != 0 && chance(up_rx_stall_percent));
endfunction

function automatic bit packet_matches(tb_link_peer_packet packet, byte unsigned bytes[$],
                                      bit prefix);
  if (prefix ? bytes.size() > packet.bytes.size() : bytes.size() != packet.bytes.size())
    return 1'b0;
  foreach (bytes[i]) if (bytes[i] != packet.bytes[i]) return 1'b0;
  return 1'b1;
endfunction

function automatic void deliver_upstream(bit cut, bit ended = 1'b0);
  int index = -1;
  for (int i = 0; i < up_rx_expect.size(); i++) begin
    if (packet_matches(up_rx_expect[i], up_rx_current, cut)) begin
      index = i;
      break;
    end
    if (!allow_loss && !up_rx_expect[i].maybe_lost) break;
  end
  if (index < 0) begin
    check(1'b0, $sformatf(
          "upstream %s packet of %0d bytes matches no packet the peer sent%s",
          cut ? "cut" : "whole",
          up_rx_current.size(),
          up_rx_expect.size() > 0 ? $sformatf(
              " (next is %0d bytes)", up_rx_expect[0].bytes.size()
          ) : ""
          ));
  end else begin
    checks++;
    if (index > 0) note($sformatf("%0d packets from the peer lost upstream", index));
    up_rx_lost += index;
    repeat (index) void'(up_rx_expect.pop_front());
    void'(up_rx_expect.pop_front());
    if (ended) up_rx_ended_packets++;
    else if (cut) begin
      if (!allow_loss) begin
        check(up_rx_cuts_allowed > 0, "upstream packet cut short with no link down in the test");
        if (up_rx_cuts_allowed > 0) up_rx_cuts_allowed--;
      end
      up_rx_cut_packets++;
    end else up_rx_packets++;
  end
  up_rx_current.delete();
endfunction

always @(posedge clk) begin
  if (dut_reset_n && up_rx_valid && up_rx_ready) begin
    if (up_rx_beat_budget > 0) up_rx_beat_budget--;
    if (up_rx_last && up_rx_keep == 8'h00) begin
      last_cut_bytes = up_rx_current.size();
      check(up_rx_data == '0, "cut beat carries data");
      check(up_rx_current.size() > 0, "cut beat with no packet open");
      deliver_upstream(1'b1);
    end else if (up_rx_last) begin
      for (int i = 0; i < 8; i++) if (up_rx_keep[i]) up_rx_current.push_back(up_rx_data[8*i+:8]);
      check(up_rx_keep inside {8'h01, 8'h03, 8'h07, 8'h0F, 8'h1F, 8'h3F, 8'h7F, 8'hFF}, $sformatf(
            "last upstream beat keep 0x%02x is not a mask of low bytes", up_rx_keep));
      deliver_upstream(1'b0);
    end else begin
      check(up_rx_keep == 8'hFF, $sformatf(
            "upstream beat before the last has keep 0x%02x", up_rx_keep));
      for (int i = 0; i < 8; i++) up_rx_current.push_back(up_rx_data[8*i+:8]);
    end
  end
end

// ENGINE RESET
function automatic void engine_end_packets();
  // Transmit: the frames already closed still go out, the rest of the packet never comes.
  if (up_tx_offset != 0) begin
    tb_link_peer_packet packet = up_tx_queue.pop_front();
    packet.cut_bytes = (up_tx_offset / dut_max_payload) * dut_max_payload;
    if (packet.cut_bytes > 0) peer_cut_pending++;
    foreach (dut_tx_expect[i]) begin
      if (dut_tx_expect[i] != packet) continue;
      if (packet.cut_bytes == 0 || (i == 0 && dut_packet_offset >= packet.cut_bytes)) begin
        if (i == 0) dut_packet_offset = 0;
        dut_tx_expect.delete(i);
      end
      break;
    end
    up_tx_offset = 0;
  end

  // Receive: the engine ends its open packet as cut short.
  if (up_rx_current.size() > 0) deliver_upstream(1'b1, 1'b1);
endfunction

function automatic void step_engine();
  if (engine_reset_request) begin
    engine_reset_request = 1'b0;
    engine_quiet = engine_reset_length + 1;
    engine_resets++;
    engine_end_packets();
  end
  engine_idle = engine_quiet > 0;
  engine_run  = engine_quiet <= 1;
  if (engine_quiet > 0) engine_quiet--;
endfunction

always @(negedge clk) begin : engine_side
  step_engine();
  drive_up_tx();
  drive_up_rx_ready();
end

task automatic engine_reset(int length = 3);
  int resets = engine_resets;
  engine_reset_length = length;
  engine_reset_request = 1'b1;
  while (engine_resets == resets || engine_idle) @(negedge clk);
endtask

// The advertised limit never moves back within a session, whatever the test holds.
function automatic int peer_limit();
  int limit = peer_limit_hold ? peer_limit_value : ((peer_buf_size + peer_committed_charge) & 16'hFFFF);
  if (peer_limit_sent && credit_diff(limit, peer_last_limit) >= 16'h8000) limit = peer_last_limit;
  return limit;
endfunction

function automatic void peer_send_afc();
  peer_last_limit = peer_limit();
  peer_limit_sent = 1'b1;
  push_word(make_afc((peer_expected - 1) & 8'hFF, peer_last_limit), 1'b1);
  peer_last_afc_cycle = cycle;
  peer_commits_unreported = 0;
endfunction

function automatic void peer_send_nac();
  push_word(make_nac(peer_expected), 1'b1);
  peer_last_nac_cycle = cycle;
endfunction

function automatic void peer_send_init();
  push_word(make_init(peer_buf_size, peer_heard, peer_phase, peer_echo), 1'b1);
  peer_init_due = cycle + peer_init_period;
endfunction

// Start of a new peer session, as after a restart of the peer
function automatic void peer_start();
  peer_state = PeerInit;
  peer_heard = 1'b0;
  peer_phase = (peer_phase + 1) & 8'hFF;
  peer_echo = 0;
  peer_expected = 0;
  peer_committed_charge = 0;
  peer_commits_unreported = 0;
  peer_limit_sent = 1'b0;
  peer_nac_outstanding = 1'b0;
  peer_packet.delete();
  peer_cut_pending = 0;
  foreach (peer_table[i]) peer_table[i].packet.maybe_lost = 1'b1;
  peer_table.delete();
  peer_oldest = 0;
  peer_sent_count = 0;
  peer_cursor = 0;
  peer_have_limit = 1'b0;
  peer_charged = 0;
  driven_good_frames = 0;
  if (peer_auto) peer_send_init();
endfunction

function automatic void peer_go_up();
  peer_state = PeerUp;
  peer_progress_cycle = cycle;
  if (peer_auto && peer_afc_enable) peer_send_afc();
endfunction

function automatic void peer_queue_packet(int length);
  tb_link_peer_packet packet = make_packet(length);
  peer_tx_queue.push_back(packet);
  up_rx_expect.push_back(packet);
endfunction

// Cut queued packets into frames as the table has room.
function automatic void peer_fill_table();
  while (peer_tx_queue.size() > 0 && peer_table.size() < 64) begin
    tb_link_peer_packet packet = peer_tx_queue.pop_front();
    int offset = 0;
    while (offset < packet.bytes.size()) begin
      tb_link_peer_frame frame = new;
      int count = packet.bytes.size() - offset;
      frame.packet = packet;
      if (count > peer_max_payload) count = peer_max_payload;
      frame.seq   = (peer_oldest + peer_table.size()) & 8'hFF;
      frame.count = count;
      frame.first = offset == 0;
      frame.last  = offset + count == packet.bytes.size();
      for (int w = 0; w < frame.words(); w++) begin
        bit [63:0] word = '0;
        for (
            int b = 0; b < 8 && offset + 8 * w + b < packet.bytes.size() && 8 * w + b < count; b++
        ) begin
          word[8*b+:8] = packet.bytes[offset+8*w+b];
        end
        frame.payload.push_back(word);
      end
      peer_table.push_back(frame);
      offset += count;
    end
  end
endfunction

function automatic void peer_transmit();
  if (!peer_auto || peer_state != PeerUp || !peer_have_limit) return;
  if (last_wire_cycle > cycle + 2) return;
  peer_fill_table();
  if (peer_cursor < peer_sent_count) begin
    push_frame(peer_table[peer_cursor]);
    peer_cursor++;
    peer_frames_replayed++;
  end else if (peer_cursor < peer_table.size() && peer_sent_count < 64 && peer_frames_sent < peer_new_frame_limit) begin
    tb_link_peer_frame frame = peer_table[peer_cursor];
    if (!peer_ignore_credit && credit_diff(peer_credit_limit, peer_charged) < frame.charge())
      return;
    peer_charged = (peer_charged + frame.charge()) & 16'hFFFF;
    if (peer_sent_count == 0) peer_progress_cycle = cycle;
    push_frame(frame);
    peer_cursor++;
    peer_sent_count++;
    peer_frames_sent++;
  end
endfunction

// A word of the block, taken at the PHY transmit port
function automatic void observe_tx(bit [63:0] data, bit ctrl);
  int kind = word_kind(data, ctrl);
  bit lost = lose_afcs && kind == KindAfc;
  if (verbose && ctrl) note($sformatf("from the block: %s 0x%016x", kind_name(kind), data));
  seen_words++;
  if (lose_action[kind] != FaultNone) begin
    if (lose_skip[kind] > 0) lose_skip[kind]--;
    else begin
      lost = 1'b1;
      lose_action[kind] = FaultNone;
      note($sformatf("peer loses a %s word of the block", kind_name(kind)));
    end
  end
  case (kind)
    KindPayload: begin
      check(tx_in_frame, "block sent a payload word outside a frame");
      if (tx_in_frame) begin
        tx_frame.payload.push_back(data);
        if (lost) tx_frame_bad = 1'b1;
      end
    end
    KindStart: begin
      check(!tx_in_frame, "block sent a start word inside a frame");
      tx_in_frame = 1'b1;
      tx_frame_lost = lost;
      tx_frame_bad = 1'b0;
      tx_start = data;
      tx_start_cycle = cycle;
      start_log_seq.push_back(data[55:48]);
      start_log_cycle.push_back(cycle);
      tx_frame = new;
      tx_frame.seq = data[55:48];
      tx_frame.count = int'(data[47:40]) + 1;
      tx_frame.first = data[39];
      tx_frame.last = data[38];
      check(data[37:0] == '0, $sformatf("start word 0x%016x has reserved bits set", data));
    end
    KindEnd: begin
      check(tx_in_frame, "block sent an end word outside a frame");
      check(data[55:32] == '0, $sformatf("end word 0x%016x has reserved bits set", data));
      if (tx_in_frame) begin
        check(tx_frame.payload.size() == tx_frame.words(), $sformatf(
              "frame %0d of %0d bytes has %0d payload words",
              tx_frame.seq,
              tx_frame.count,
              tx_frame.payload.size()
              ));
        check(data[31:0] == frame_crc(tx_start, tx_frame.payload), $sformatf(
              "frame %0d has a wrong CRC-32", tx_frame.seq));
        for (int b = tx_frame.count; b < 8 * tx_frame.words(); b++) begin
          check(tx_frame.payload[b/8][8*(b%8)+:8] == 8'h00, $sformatf(
                "frame %0d padding not zero", tx_frame.seq));
        end
        dut_frame(tx_frame, tx_frame_lost, tx_frame_bad || lost);
      end
      tx_in_frame = 1'b0;
    end
    KindAfc, KindNac, KindInit: begin
      check(!tx_in_frame, $sformatf("block sent a %s word inside a frame", kind_name(kind)));
      check(ctrl_crc_good(data), $sformatf(
            "%s word 0x%016x from the block has a wrong CRC-16", kind_name(kind), data));
      if (kind == KindAfc) check(data[31:24] == '0, "AFC reserved bits set");
      if (kind == KindNac) check(data[47:16] == '0, "NAC reserved bits set");
      if (kind == KindInit) check(data[38:32] == '0, "INIT reserved bits set");
      if (kind == KindAfc) dut_afc(data[55:48], data[47:32], data[23:16], lost);
      if (kind == KindNac) dut_nac(data[55:48], lost);
      if (kind == KindInit) dut_init(data[55:40], data[39], data[31:24], data[23:16], lost);
    end
    default: check(1'b0, $sformatf("block sent a control word of unknown type 0x%016x", data));
  endcase
endfunction

function automatic void dut_new_session();
  dut_sessions++;
  dut_phase = DutInitUnheard;
  dut_next_new = 0;
  dut_oldest = 0;
  dut_charged = 0;
  dut_frames.delete();
  dut_packet_offset = 0;
  dut_in_replay = 1'b0;
  dut_limit_seen = 1'b0;
  dut_nac_seen = 1'b0;
  afc_driven_in_session = 1'b0;
  afc_limit_seen = 1'b0;
  init_driven_after_dut_init = 1'b0;
  up_word_driven = 1'b0;
  dut_kept_phase = -1;
  dut_kept_phase_before = -1;
  dut_session_cycle = cycle;
  if (dut_tx_expect.size() > 0 || peer_packet.size() > 0) begin
    check(allow_loss, "the block restarted its session with packets in flight");
    note($sformatf("%0d whole packets to the peer lost by the block's restart", dut_tx_expect.size()
         ));
    dut_tx_expect.delete();
    peer_packet.delete();
    peer_cut_pending = 0;
  end
endfunction

function automatic void dut_init(int buf_size, bit heard, int phase, int echo, bit lost);
  int since = int'(cycle - dut_last_init_cycle);
  bit new_echo = heard && echo != dut_last_init_echo;  // sent at once, off the INIT_TIMER beat
  seen_inits++;
  if (heard) seen_inits_heard++;
  check(buf_size == BufWords, $sformatf("INIT carries buffer size %0d", buf_size));
  if (!heard) check(echo == 0, $sformatf("INIT without the heard flag echoes phase %0d", echo));
  else dut_echo_check("INIT", echo);
  if (phase != dut_phase_number) begin
    check(phase == ((dut_phase_number + 1) & 8'hFF), $sformatf(
          "INIT opens phase %0d after phase %0d", phase, dut_phase_number));
    check(!heard, "first INIT of an Init phase has the heard flag set");
    dut_phase_number = phase;
    dut_new_session();
    dut_init_seen = 1'b1;
  end else begin
    check(heard || dut_phase != DutInitHeard,
          "INIT without the heard flag after the peer was heard");
    check(dut_phase != DutUp, "block sent INIT while Up");
    check(dut_phase != DutReset, $sformatf(
          "first INIT after reset carries phase %0d, expected 1", phase));
    if (heard) begin
      check(dut_phase == DutInitHeard || init_driven_after_dut_init,
            "block claims to have heard the peer before any INIT reached it");
      if (dut_phase == DutInitHeard && !new_echo && check_init_period && phy_tx_stall_percent == 0
          && !phy_tx_hold)
        check(since >= dut_init_timer - 2 && since <= dut_init_timer + 8, $sformatf(
              "INIT with the heard flag resent after %0d cycles with INIT_TIMER %0d",
              since,
              dut_init_timer
              ));
      dut_phase = DutInitHeard;
    end else if (check_init_period && phy_tx_stall_percent == 0 && !phy_tx_hold)
      check(since >= dut_init_timer - 2 && since <= dut_init_timer + 8, $sformatf(
            "INIT resent after %0d cycles with INIT_TIMER %0d", since, dut_init_timer));
  end
  dut_last_init_cycle = cycle;
  dut_last_init_echo  = heard ? echo : -1;
  if (!peer_auto && !lost) peer_echo = phase;
  if (lost || !peer_auto) return;

  // Peer handshake
  if (peer_state == PeerUp) begin
    if (!heard || phase != peer_echo) begin
      note("peer sees the block restart");
      peer_start();
      peer_heard = 1'b1;
      peer_echo  = phase;
      peer_send_init();
    end else if (echo == peer_phase) peer_send_afc();
  end else if (peer_state == PeerInit) begin
    if (!peer_heard || phase != peer_echo) begin
      peer_heard = 1'b1;
      peer_echo  = phase;
      peer_send_init();
    end
    if (heard && echo == peer_phase) peer_go_up();
  end
endfunction

// The echo must be the peer phase last given to the block. The one before is
// allowed for a few cycles because the word may have been taken just before.
function automatic void dut_echo_check(string what, int echo);
  bit recent = cycle < dut_kept_phase_cycle + link_latency + 24 || phy_tx_stall_percent != 0
      || phy_tx_hold;
  check(echo == dut_kept_phase || (recent && echo == dut_kept_phase_before), $sformatf(
        "%s echoes phase %0d, the block was given phase %0d", what, echo, dut_kept_phase));
endfunction

function automatic void dut_afc(int ack, int limit, int echo, bit lost);
  seen_afcs++;
  dut_last_afc_cycle = cycle;
  afc_log.push_back(ack);
  dut_last_afc_echo = echo;
  dut_echo_check("AFC", echo);
  if (dut_phase != DutUp) begin
    check(dut_phase == DutInitHeard || init_driven_after_dut_init,
          "block sent AFC before hearing the peer");
    check(up_word_driven, "block went up without an INIT or AFC echoing its phase");
    dut_phase = DutUp;
    dut_first_afc_cycle = cycle;
    dut_last_ack = 8'hFF;
  end
  check(seq_diff(ack, dut_last_ack) <= seq_diff(driven_good_frames, dut_last_ack), $sformatf(
        "AFC acknowledges %0d, beyond the frames given (last ack %0d)", ack, dut_last_ack));
  check(seq_diff(ack, dut_last_ack) < 128, $sformatf(
        "AFC acknowledgment moved back from %0d to %0d", dut_last_ack, ack));
  dut_last_ack = ack;
  if (dut_limit_seen)
    check(credit_diff(limit, dut_last_limit) < 16'h8000, $sformatf(
          "AFC credit limit moved back from %0d to %0d", dut_last_limit, limit));
  check(credit_diff(limit, BufWords) <= peer_committed_charge_bound() || credit_diff(limit, BufWords
        ) >= 16'h8000, $sformatf("AFC credit limit %0d exceeds the buffer plus frames given", limit
        ));
  dut_last_limit = limit;
  dut_limit_seen = 1'b1;
  if (lost || !peer_auto) return;

  if (echo != peer_phase) return;
  if (peer_state == PeerInit && peer_heard) peer_go_up();
  if (peer_state != PeerUp) return;
  peer_afcs_taken++;
  if (seq_diff(ack, (peer_oldest - 1) & 8'hFF) <= peer_sent_count) begin
    int freed = seq_diff(ack, (peer_oldest - 1) & 8'hFF);
    if (freed > 0) peer_progress_cycle = cycle;
    repeat (freed) void'(peer_table.pop_front());
    peer_oldest = (peer_oldest + freed) & 8'hFF;
    peer_sent_count -= freed;
    peer_cursor = (peer_cursor > freed) ? peer_cursor - freed : 0;
  end else
    check(1'b0, $sformatf(
          "AFC %0d outside the peer's window %0d to %0d",
          ack,
          peer_oldest,
          (peer_oldest + peer_sent_count - 1) & 8'hFF
          ));
  peer_credit_limit = limit;
  peer_have_limit   = 1'b1;
endfunction


function automatic int peer_committed_charge_bound();
  return dut_charge_given;
endfunction

function automatic void dut_nac(int seq, bit lost);
  int since = int'(cycle - dut_last_nac_cycle);
  seen_nacs++;
  check(dut_phase == DutUp, "block sent NAC outside Up");
  if (dut_nac_seen && seq == dut_last_nac && check_nac_period && phy_tx_stall_percent == 0 && !phy_tx_hold
        && since < dut_nac_timer + 200)
    check(since >= dut_nac_timer - 2 && since <= dut_nac_timer + 8, $sformatf(
          "NAC resent after %0d cycles with NAC_TIMER %0d", since, dut_nac_timer));
  dut_last_nac = seq;
  dut_last_nac_cycle = cycle;
  dut_nac_seen = 1'b1;
  if (lost || !peer_auto || peer_state != PeerUp) return;
  peer_nacs_taken++;
  if (seq_diff(seq, peer_oldest) < peer_sent_count) begin
    peer_cursor = seq_diff(seq, peer_oldest);
  end else
    check(seq_diff(seq, peer_oldest) == peer_sent_count, $sformatf(
          "NAC %0d outside the peer's window %0d to %0d",
          seq,
          peer_oldest,
          (peer_oldest + peer_sent_count) & 8'hFF
          ));
endfunction

function automatic void dut_frame(tb_link_peer_frame frame, bit lost, bit bad);
  int age = seq_diff(dut_next_new, frame.seq);
  check(dut_phase == DutUp, $sformatf("block sent frame %0d outside Up", frame.seq));
  check(afc_driven_in_session, $sformatf(
        "block sent frame %0d before any AFC of the session", frame.seq));
  check(frame.count >= 1 && frame.count <= 256, "frame byte count out of range");
  if (frame.seq == dut_next_new) begin
    tb_link_peer_packet packet = dut_tx_expect.size() > 0 ? dut_tx_expect[0] : null;
    int expected_count;
    seen_new_frames++;
    if (dut_in_replay) dut_in_replay = 1'b0;
    check(seq_diff(frame.seq, dut_oldest) < 64, $sformatf(
          "new frame %0d with frame %0d unacknowledged exceeds the window", frame.seq, dut_oldest));
    check(credit_diff(driven_limit, dut_charged) >= frame.charge(), $sformatf(
          "new frame %0d costs %0d words with %0d words of credit left",
          frame.seq,
          frame.charge(),
          credit_diff(
              driven_limit, dut_charged
          )
          ));
    dut_charged = (dut_charged + frame.charge()) & 16'hFFFF;
    if (packet == null)
      check(1'b0, $sformatf("block sent frame %0d with no packet taken whole", frame.seq));
    else begin
      int length = (packet.cut_bytes >= 0) ? packet.cut_bytes : packet.bytes.size();
      expected_count = length - dut_packet_offset;
      if (expected_count > dut_max_payload) expected_count = dut_max_payload;
      check(
          frame.count == expected_count && frame.first == (dut_packet_offset == 0)
              && frame.last == (dut_packet_offset + frame.count == packet.bytes.size()),
          $sformatf(
          "frame %0d is %0d bytes first %0d last %0d, expected %0d bytes at offset %0d of a %0d byte packet",
          frame.seq,
          frame.count,
          frame.first,
          frame.last,
          expected_count,
          dut_packet_offset,
          packet.bytes.size()
          ));
      for (int b = 0; b < frame.count && dut_packet_offset + b < packet.bytes.size(); b++) begin
        if (frame.payload[b/8][8*(b%8)+:8] != packet.bytes[dut_packet_offset+b]) begin
          check(1'b0, $sformatf("frame %0d byte %0d differs from the packet", frame.seq, b));
          break;
        end
      end
      dut_packet_offset += frame.count;
      if (dut_packet_offset >= length) begin
        dut_packet_offset = 0;
        void'(dut_tx_expect.pop_front());
      end
    end
    dut_frames[frame.seq] = frame;
    dut_next_new = (dut_next_new + 1) & 8'hFF;
  end else if (age >= 1 && age <= 64 && dut_frames.exists(frame.seq)) begin
    seen_replayed_frames++;

    // The frame on the port when an AFC frees it is finished, and the replay then skips it.
    if (seq_diff(dut_oldest, frame.seq) >= 1 && seq_diff(dut_oldest, frame.seq) <= 64)
      check(tx_start_cycle < oldest_moved_cycle + 16, $sformatf(
            "replayed frame %0d started %0d cycles after an AFC freed it",
            frame.seq,
            tx_start_cycle - oldest_moved_cycle
            ));
    check(frame.same(dut_frames[frame.seq]), $sformatf(
          "replayed frame %0d differs from its first sending", frame.seq));
    if (!dut_in_replay || seq_diff(
            frame.seq, dut_last_seq
        ) == 0 || seq_diff(
            frame.seq, dut_last_seq
        ) > 64) begin
      seen_replays++;
      dut_last_replay_cycle = cycle;
    end
    dut_in_replay = 1'b1;
  end else check(1'b0, $sformatf("block sent frame %0d, next new is %0d", frame.seq, dut_next_new));
  dut_last_seq = frame.seq;
  seq_log.push_back(frame.seq);
  if (lost || !peer_auto || peer_state != PeerUp) return;

  // Peer receiver
  if (!bad && frame.seq == peer_expected) begin
    peer_expected = (peer_expected + 1) & 8'hFF;
    peer_committed_charge += frame.charge();
    peer_commits_unreported++;
    peer_frames_committed++;
    peer_nac_outstanding = 1'b0;
    if (frame.first && peer_packet.size() > 0 && peer_cut_pending > 0) begin
      peer_cut_pending--;
      peer_packet.delete();
    end
    check(frame.first == (peer_packet.size() == 0), $sformatf(
          "frame %0d first flag %0d inside a packet of %0d bytes",
          frame.seq,
          frame.first,
          peer_packet.size()
          ));
    for (int b = 0; b < frame.count; b++) peer_packet.push_back(frame.payload[b/8][8*(b%8)+:8]);
    if (frame.last) begin
      peer_packets_received++;
      peer_packet.delete();
    end
    if (peer_afc_enable && peer_commits_unreported >= peer_afc_frames) peer_send_afc();
  end else if (!bad && seq_diff(
          peer_expected, frame.seq
      ) >= 1 && seq_diff(
          peer_expected, frame.seq
      ) <= 64) begin
    peer_duplicates++;
    if (peer_afc_enable) peer_send_afc();
  end else if (peer_nac_enable && !peer_nac_outstanding) begin
    peer_nac_outstanding = 1'b1;
    peer_send_nac();
  end
endfunction

// Frames that the block takes in order, for the credit bound
always @(posedge clk) begin
  if (dut_reset_n && phy_rx_valid && phy_rx_ctrl && phy_rx_data[63:56] == 8'h38 && !phy_rx_err)
    dut_charge_given <= dut_charge_given + charge_of_last_start;
  if (dut_reset_n && phy_rx_valid && phy_rx_ctrl && phy_rx_data[63:56] == 8'h07)
    charge_of_last_start <= ((int'(phy_rx_data[47:40]) + 8) / 8 < 8) ? 8 : (int'(phy_rx_data[47:40]) + 8) / 8;
end

always @(posedge clk) begin
  if (dut_reset_n && phy_tx_valid && phy_tx_ready) observe_tx(phy_tx_data, phy_tx_ctrl);
end

// Peer timers and transmission
always @(posedge clk) begin
  if (peer_auto) begin
    if (peer_state == PeerInit && cycle >= peer_init_due) peer_send_init();
    if (peer_state == PeerUp) begin
      if (peer_afc_enable && cycle - peer_last_afc_cycle >= peer_afc_refresh) peer_send_afc();
      if (peer_nac_outstanding && cycle - peer_last_nac_cycle >= peer_nac_period) peer_send_nac();
      if (peer_replay_enable && peer_sent_count > 0 && cycle - peer_progress_cycle >= peer_replay_period) begin
        peer_cursor = 0;
        peer_progress_cycle = cycle;
      end
      peer_transmit();
    end
  end
end

// BLOCK RESET AND BRING-UP
task automatic dut_reset(int length = 5);
  @(negedge clk);
  dut_reset_n = 1'b0;
  dut_session_cycle = cycle;

  // The upper side drops the packets it was in the middle of, both ways.
  if (up_tx_offset != 0) begin
    void'(up_tx_queue.pop_front());
    up_tx_offset = 0;
  end
  if (up_rx_current.size() > 0) deliver_upstream(1'b1);
  repeat (length) @(negedge clk);
  dut_phase = DutReset;
  dut_init_seen = 1'b0;
  dut_phase_number = 0;
  tx_in_frame = 1'b0;
  seen_new_frames = 0;
  seen_replayed_frames = 0;
  seen_replays = 0;
  seen_afcs = 0;
  seen_nacs = 0;
  seen_inits = 0;
  seen_inits_heard = 0;
  foreach (driven_good[k]) begin
    driven_good[k] = 0;
    driven_faulted[k] = 0;
  end
  dut_charge_given = 0;
  dut_sessions = 0;
  peer_frames_sent = 0;
  peer_frames_replayed = 0;
  dut_max_payload = 256;
  dut_init_timer = 1024;
  dut_nac_timer = 512;
  dut_reset_n = 1'b1;
endtask

task automatic dut_reset_now();
  dut_reset();
endtask

task automatic set_timers(int afc_frames = 4, int afc_timer = 64, int afc_refresh = 2048,
                          int nac_timer = 512, int replay_timer = 1024, int init_timer = 1024,
                          int replay_limit = 4, int max_payload = 256);
  reg_write(RegMaxPayload, max_payload);
  reg_write(RegAfcFrames, afc_frames);
  reg_write(RegAfcTimer, afc_timer);
  reg_write(RegAfcRefresh, afc_refresh);
  reg_write(RegNacTimer, nac_timer);
  reg_write(RegReplayTimer, replay_timer);
  reg_write(RegInitTimer, init_timer);
  reg_write(RegReplayLimit, replay_limit);
  dut_max_payload = max_payload;
  dut_init_timer  = init_timer;
  dut_nac_timer   = nac_timer;
endtask

task automatic enable(bit auto_restart = 1'b0);
  reg_write(RegCtrl, {30'b0, auto_restart, 1'b1});
endtask

// Both ends up through the peer's own handshake
task automatic bring_up(bit auto_restart = 1'b0);
  peer_start();
  enable(auto_restart);
  wait_state(LinkUp, 20000, "bring-up");
  for (int i = 0; i < 5000 && !(peer_state == PeerUp && peer_have_limit); i++) @(posedge clk);
  check(peer_state == PeerUp && peer_have_limit, "peer not up with credit after bring-up");
endtask

// Wait until both directions are empty.
task automatic drain(int limit = 200000);
  int waited = 0;
  while (waited < limit && (up_tx_queue.size() > 0 || dut_tx_expect.size() > 0 || rx_expect_pending()
                              || peer_tx_queue.size() > 0 || peer_sent_count > 0 || rx_queue.size() > 0
                              || (peer_auto && peer_expected != dut_next_new))) begin
    @(posedge clk);
    waited++;
  end
  check(waited < limit, $sformatf(
        "traffic not drained after %0d cycles: to the block %0d+%0d, from the peer %0d+%0d, peer table %0d, peer expects %0d of %0d",
        limit,
        up_tx_queue.size(),
        dut_tx_expect.size(),
        peer_tx_queue.size(),
        up_rx_expect.size(),
        peer_sent_count,
        peer_expected,
        dut_next_new
        ));
  while (up_rx_expect.size() > 0 && up_rx_expect[0].maybe_lost) begin
    void'(up_rx_expect.pop_front());
    up_rx_lost++;
  end
endtask

function automatic bit rx_expect_pending();
  foreach (up_rx_expect[i]) if (!up_rx_expect[i].maybe_lost) return 1'b1;
  return 1'b0;
endfunction

// Counters that follow from the PHY transmit port alone
task automatic check_tx_counters();
  bit [31:0] value;
  int earlier;
  earlier = seen_new_frames;
  read_counter(CntFramesSent, value);
  check(value >= earlier && value <= seen_new_frames, $sformatf(
        "FRAMES_SENT %0d, port shows %0d", value, seen_new_frames));
  earlier = seen_replayed_frames;
  read_counter(CntFramesReplayed, value);
  check(value >= earlier && value <= seen_replayed_frames, $sformatf(
        "FRAMES_REPLAYED %0d, port shows %0d", value, seen_replayed_frames));
  earlier = seen_afcs;
  wait_cycles(4);
  read_counter(CntAfcsSent, value);
  check(value + 1 >= earlier && value <= seen_afcs, $sformatf(
        "AFCS_SENT %0d, port shows %0d", value, seen_afcs));
  earlier = seen_nacs;
  read_counter(CntNacsSent, value);
  check(value + 1 >= earlier && value <= seen_nacs, $sformatf(
        "NACS_SENT %0d, port shows %0d", value, seen_nacs));
endtask
