package tb_link_pkg;

  // PHY WORDS
  typedef struct packed {
    logic        ctrl;
    logic        err;
    logic [63:0] data;
  } tb_phy_word_t;

  typedef enum int unsigned {
    KindStart,
    KindPayload,
    KindEnd,
    KindAfc,
    KindNac,
    KindInit,
    KindUnknown
  } tb_word_kind_e;

  // Channel faults
  typedef enum int unsigned {
    FaultDrop,
    FaultCorrupt,
    FaultCtrlFlip,
    FaultSymbol
  } tb_fault_e;

  localparam logic [7:0] CodeStart = 8'h07;
  localparam logic [7:0] CodeEnd = 8'h38;
  localparam logic [7:0] CodeAfc = 8'hC1;
  localparam logic [7:0] CodeNac = 8'hE6;
  localparam logic [7:0] CodeInit = 8'h9A;

  localparam logic [31:0] Crc32Generator = 32'h04C1_1DB7;
  localparam logic [15:0] Crc16Generator = 16'h1021;
  localparam logic [31:0] Crc32Seed = 32'hFFFF_FFFF;
  localparam logic [15:0] Crc16Seed = 16'hFFFF;

  // Decoded word
  typedef struct {
    tb_word_kind_e kind;
    logic [7:0]    seq;        // start, AFC, NAC
    int unsigned   bytes;      // start, 1 to 256
    bit            first;
    bit            last;
    logic [31:0]   crc32;      // end
    logic [15:0]   limit;      // AFC
    logic [15:0]   buf_words;  // INIT
    bit            heard;      // INIT
    logic [7:0]    phase;      // INIT, own phase of the sender
    logic [7:0]    echo;       // INIT, AFC, peer phase echoed
    bit            crc16_ok;   // AFC, NAC, INIT
  } tb_word_fields_t;

  // RANDOM NUMBERS
  class tb_link_rng;
    local bit [63:0] state;

    function new(longint unsigned seed, longint unsigned stream);
      state = (64'(seed) * 64'h9E37_79B9_7F4A_7C15) ^ (64'(stream) * 64'hD1B5_4A32_D192_ED03)
          ^ 64'h5DEE_CE66_D1CE_4E5B;
      if (state == 64'd0) state = 64'd1;
      repeat (8) void'(next());
    endfunction

    // xorshift64*
    function bit [63:0] next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      bit [63:0] span;
      if (high <= low) return low;
      span = 64'(high - low) + 64'd1;
      return low + 32'(next() % span);
    endfunction

    function bit chance(int unsigned percent);
      return 32'(next() % 64'd100) < percent;
    endfunction

    // One in n, never for n of zero
    function bit one_in(int unsigned n);
      if (n == 0) return 1'b0;
      return 32'(next() % 64'(n)) == 0;
    endfunction

    function bit per_million(int unsigned rate);
      return 32'(next() % 64'd1_000_000) < rate;
    endfunction

    function bit [7:0] byte_value();
      bit [63:0] value = next();
      return value[47:40];
    endfunction
  endclass

  // CRCS
  // Bit-serial, no reflection and no final inversion, bit 63 first
  function automatic logic [31:0] crc32_step(logic [31:0] crc, logic [63:0] word);
    for (int i = 63; i >= 0; i--) begin
      logic feedback = crc[31] ^ word[i];
      crc = {crc[30:0], 1'b0};
      if (feedback) crc ^= Crc32Generator;
    end
    return crc;
  endfunction

  function automatic logic [15:0] crc16_of(logic [63:0] word);
    logic [15:0] crc = Crc16Seed;
    for (int i = 63; i >= 16; i--) begin
      logic feedback = crc[15] ^ word[i];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc ^= Crc16Generator;
    end
    return crc;
  endfunction

  function automatic logic [31:0] crc32_of_frame(logic [63:0] start, logic [63:0] payload[$]);
    logic [31:0] crc = crc32_step(Crc32Seed, start);
    foreach (payload[i]) crc = crc32_step(crc, payload[i]);
    return crc;
  endfunction

  // ENCODE
  function automatic logic [63:0] with_crc16(logic [63:0] word);
    word[15:0] = crc16_of(word);
    return word;
  endfunction

  function automatic logic [63:0] start_word(logic [7:0] seq, int unsigned bytes, bit first,
                                             bit last);
    logic [63:0] word = '0;
    word[63:56] = CodeStart;
    word[55:48] = seq;
    word[47:40] = 8'(bytes - 1);
    word[39] = first;
    word[38] = last;
    return word;
  endfunction

  function automatic logic [63:0] end_word(logic [31:0] crc);
    logic [63:0] word = '0;
    word[63:56] = CodeEnd;
    word[31:0]  = crc;
    return word;
  endfunction

  function automatic logic [63:0] afc_word(logic [7:0] ack, logic [15:0] limit, logic [7:0] echo);
    logic [63:0] word = '0;
    word[63:56] = CodeAfc;
    word[55:48] = ack;
    word[47:32] = limit;
    word[23:16] = echo;
    return with_crc16(word);
  endfunction

  function automatic logic [63:0] nac_word(logic [7:0] expected);
    logic [63:0] word = '0;
    word[63:56] = CodeNac;
    word[55:48] = expected;
    return with_crc16(word);
  endfunction

  // The echo is sent as zero while the heard flag is clear
  function automatic logic [63:0] init_word(logic [15:0] buf_words, bit heard, logic [7:0] phase,
                                            logic [7:0] echo);
    logic [63:0] word = '0;
    word[63:56] = CodeInit;
    word[55:40] = buf_words;
    word[39] = heard;
    word[31:24] = phase;
    word[23:16] = heard ? echo : 8'd0;
    return with_crc16(word);
  endfunction

  // Payload words of a frame, zero padded
  function automatic void pack_payload(input byte unsigned bytes[$], output logic [63:0] words[$]);
    words = {};
    for (int i = 0; i < bytes.size(); i += 8) begin
      logic [63:0] word = '0;
      for (int b = 0; b < 8 && i + b < bytes.size(); b++) word[8*b+:8] = bytes[i+b];
      words.push_back(word);
    end
  endfunction

  // Whole frame as PHY words, start to end
  function automatic void build_frame(input logic [7:0] seq, input byte unsigned bytes[$],
                                      input bit first, input bit last,
                                      output tb_phy_word_t frame[$]);
    logic [63:0] start = start_word(seq, bytes.size(), first, last);
    logic [63:0] payload[$];
    pack_payload(bytes, payload);
    frame = {};
    frame.push_back('{ctrl: 1'b1, err: 1'b0, data: start});
    foreach (payload[i]) frame.push_back('{ctrl: 1'b0, err: 1'b0, data: payload[i]});
    frame.push_back('{ctrl: 1'b1, err: 1'b0, data: end_word(crc32_of_frame(start, payload))});
  endfunction

  // Frame byte counts of a packet cut at max_payload bytes
  function automatic void cut_packet(input int unsigned packet_bytes,
                                     input int unsigned max_payload, output int unsigned counts[$]);
    int unsigned left = packet_bytes;
    counts = {};
    while (left > max_payload) begin
      counts.push_back(max_payload);
      left -= max_payload;
    end
    counts.push_back(left);
  endfunction

  // Credit charge of a frame
  function automatic int unsigned frame_charge(int unsigned bytes);
    int unsigned words = (bytes + 7) / 8;
    return words > 8 ? words : 8;
  endfunction

  // DECODE
  function automatic tb_word_kind_e word_kind(logic ctrl, logic [63:0] data);
    if (!ctrl) return KindPayload;
    case (data[63:56])
      CodeStart: return KindStart;
      CodeEnd:   return KindEnd;
      CodeAfc:   return KindAfc;
      CodeNac:   return KindNac;
      CodeInit:  return KindInit;
      default:   return KindUnknown;
    endcase
  endfunction

  function automatic tb_word_fields_t decode_word(logic ctrl, logic [63:0] data);
    tb_word_fields_t fields;
    fields = '{
        kind: word_kind(ctrl, data),
        seq: data[55:48],
        bytes: int'(data[47:40]) + 1,
        first: data[39],
        last: data[38],
        crc32: data[31:0],
        limit: data[47:32],
        buf_words: data[55:40],
        heard: data[39],
        phase: data[31:24],
        echo: data[23:16],
        crc16_ok: data[15:0] == crc16_of(data)
    };
    return fields;
  endfunction

  function automatic string kind_name(tb_word_kind_e kind);
    case (kind)
      KindStart: return "start";
      KindPayload: return "payload";
      KindEnd: return "end";
      KindAfc: return "AFC";
      KindNac: return "NAC";
      KindInit: return "INIT";
      default: return "unknown";
    endcase
  endfunction

  // Sequence distance b - a, modulo 256
  function automatic int unsigned seq_distance(logic [7:0] a, logic [7:0] b);
    logic [7:0] diff = b - a;
    return int'(diff);
  endfunction

endpackage
