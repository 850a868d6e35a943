// Link receive parser: word checks, framing, CRCs, sequence sort and receive buffer writes.
module mo_link_receiver
  import mo_link_pkg::*;
#(
    parameter mo_link_cfg_t Cfg = MoLinkDefaultCfg,
    localparam int unsigned BufAddrWidth = $clog2(Cfg.BufWords),
    localparam int unsigned TailWidth = $clog2(Cfg.RxFrames + 1)
) (
    input logic        clk_i,
    input logic        rst_ni,
    input link_state_e state_i,
    input logic        session_i,
    input logic        flush_i,

    // PHY receive
    input logic [WordWidth-1:0] phy_data_i,
    input logic                 phy_ctrl_i,
    input logic                 phy_err_i,
    input logic                 phy_valid_i,

    // Receive buffer writes
    output logic                    buf_wr_o,
    output logic [BufAddrWidth-1:0] buf_wr_addr_o,
    output logic [   WordWidth-1:0] buf_wr_data_o,

    // Committed frames to delivery
    output logic                    commit_valid_o,
    output bytes_t                  commit_bytes_o,
    output logic                    commit_first_o,
    output logic                    commit_last_o,
    output logic    [TailWidth-1:0] tail_frames_o,
    input  logic                    free_valid_i,
    input  credit_t                 free_charge_i,

    // To link control
    output rx_ctrl_t     rx_ctrl_o,
    output logic         frame_bad_o,
    output logic         duplicate_o,
    output seq_t         expected_seq_o,
    output link_events_t events_o
);

  localparam logic [BufAddrWidth-1:0] LastAddr = BufAddrWidth'(Cfg.BufWords - 1);
  localparam credit_t BufCharge = credit_t'(Cfg.BufWords);
  localparam logic [TailWidth-1:0] TailMax = TailWidth'(Cfg.RxFrames);
  localparam frame_words_t CountMax = '1;
  localparam logic [31:0] Crc32StartTerms = crc32_state_terms(Crc32Init);
  localparam seq_t DuplicateSpan = 8'd64;

  typedef logic [BufAddrWidth-1:0] buf_addr_t;

  // INPUT REGISTERS
  logic                 in_valid_q;
  logic                 in_ctrl_q;
  logic                 in_err_q;
  logic [WordWidth-1:0] in_data_q;
  logic [          7:0] in_type;
  logic [          7:0] in_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_ctrl_q  <= 1'b0;
      in_err_q   <= 1'b0;
    end else begin
      in_valid_q <= phy_valid_i;
      in_ctrl_q  <= phy_ctrl_i;
      in_err_q   <= phy_err_i;
    end
  end

  always_ff @(posedge clk_i) begin
    in_data_q <= phy_data_i;
  end

  assign in_type  = in_data_q[TypeLsb+:8];
  assign in_count = in_data_q[CountLsb+:8];

  // DECODE
  logic                         dec_payload_q;
  logic                         dec_start_q;
  logic                         dec_end_q;
  logic                         dec_other_q;  // control word that is neither start nor end
  logic                         dec_known_q;
  logic                         dec_afc_q;
  logic                         dec_nac_q;
  logic                         dec_init_q;
  logic                         dec_err_q;
  logic         [WordWidth-1:0] dec_data_q;
  logic         [         15:0] dec_syndrome_q;  // zero for a good CRC-16
  logic         [         31:0] dec_terms_q;
  bytes_t                       dec_bytes_q;
  frame_words_t                 dec_words_q;
  frame_words_t                 dec_charge_q;
  logic                         in_start;
  logic                         in_end;

  assign in_start = in_ctrl_q && (in_type == TypeStart);
  assign in_end   = in_ctrl_q && (in_type == TypeEnd);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_payload_q <= 1'b0;
      dec_start_q   <= 1'b0;
      dec_end_q     <= 1'b0;
      dec_other_q   <= 1'b0;
      dec_known_q   <= 1'b0;
      dec_afc_q     <= 1'b0;
      dec_nac_q     <= 1'b0;
      dec_init_q    <= 1'b0;
      dec_err_q     <= 1'b0;
    end else begin
      dec_payload_q <= in_valid_q && !in_ctrl_q;
      dec_start_q   <= in_valid_q && in_start;
      dec_end_q     <= in_valid_q && in_end;
      dec_other_q   <= in_valid_q && in_ctrl_q && !in_start && !in_end;
      dec_afc_q     <= (in_type == TypeAfc);
      dec_nac_q     <= (in_type == TypeNac);
      dec_init_q    <= (in_type == TypeInit);
      dec_known_q   <= (in_type == TypeAfc) || (in_type == TypeNac) || (in_type == TypeInit);
      dec_err_q     <= in_valid_q && in_err_q;
    end
  end

  // Word contents and the data terms of the CRC-32, a stage ahead of the feedback
  always_ff @(posedge clk_i) begin
    dec_data_q <= in_data_q;
    dec_syndrome_q <= crc16_ctrl(in_data_q) ^ in_data_q[Crc16Lsb+:16];
    dec_terms_q <= crc32_data_terms(in_data_q);
    dec_bytes_q <= bytes_t'(in_count) + bytes_t'(1);
    dec_words_q <= frame_words_t'(in_count[7:3]) + frame_words_t'(1);
    dec_charge_q   <= (in_count[7:3] < 5'd7) ? frame_words_t'(MinCharge)
                                             : frame_words_t'(in_count[7:3]) + frame_words_t'(1);
  end

  // STATE SHARED BY THE STAGES
  seq_t                expected_q;
  seq_t                expected_plus_q;  // expected_q + 1
  buf_addr_t           wr_ptr_q;  // end of the committed words
  buf_addr_t           wr_cursor_q;  // next word of the frame being written
  credit_t             free_q;  // charge units not committed or reserved
  logic                start_return_q;  // space was given back as this frame started
  logic                start_late_q;
  credit_t             need_early_q;
  credit_t             need_late_q;
  credit_t             need;
  logic                commit_fire;
  logic                commit_drop;
  logic                live;

  // FRAMING
  logic                frame_q;
  logic                run_q;  // inside a stray run, already counted
  seq_t                frame_seq_q;
  bytes_t              frame_bytes_q;
  logic                frame_first_q;
  logic                frame_last_q;
  frame_words_t        frame_words_q;
  frame_words_t        frame_charge_q;
  frame_words_t        frame_count_q;
  logic                frame_up_q;
  logic                frame_sym_q;
  logic                frame_writing_q;
  logic         [31:0] crc_q;

  logic                in_frame_payload;
  logic                first_payload;
  logic                seq_hit;
  logic                fits;
  logic                write_start;
  logic                write_word;
  logic                close_end;
  logic                close_broken;
  logic                close_cut;
  logic                close;
  logic                stray;
  logic                reserve;
  logic                release_early;
  buf_addr_t           cursor_next;

  assign in_frame_payload = frame_q && dec_payload_q;
  assign first_payload = in_frame_payload && (frame_count_q == '0);

  // The previous frame may commit in this very cycle, so both numbers are compared.
  assign seq_hit = commit_fire ? (frame_seq_q == expected_plus_q) : (frame_seq_q == expected_q);
  // Space given back in the cycle of the start word reaches free_q a cycle
  // after the first payload word, so the charge less that space is checked.
  always_comb begin
    need = credit_t'(frame_charge_q);
    if (start_return_q) begin
      need = start_late_q ? need_late_q : need_early_q;
    end
  end

  assign fits = need[CreditWidth-1] || (need <= free_q);

  assign write_start = first_payload && frame_up_q && (state_i == LinkUp) && !frame_sym_q
                       && !dec_err_q && seq_hit && fits;
  assign write_word = in_frame_payload && (state_i == LinkUp)
                      && (first_payload ? write_start
                                        : frame_writing_q && (frame_count_q < frame_words_q));

  assign close_end = frame_q && dec_end_q;
  assign close_broken = frame_q && (dec_start_q || dec_other_q);
  assign close_cut = frame_q && flush_i && !dec_end_q && !dec_start_q && !dec_other_q;
  assign close = close_end || close_broken || close_cut;
  assign stray = !frame_q && (dec_payload_q || dec_end_q) && !run_q;

  // A frame cut short by a control word or by the flush gives its space back at once.
  assign reserve = write_start;
  assign release_early = (close_broken || close_cut) && frame_writing_q;

  assign cursor_next = (wr_cursor_q == LastAddr) ? '0 : wr_cursor_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q         <= 1'b0;
      run_q           <= 1'b0;
      frame_seq_q     <= '0;
      frame_bytes_q   <= '0;
      frame_first_q   <= 1'b0;
      frame_last_q    <= 1'b0;
      frame_words_q   <= '0;
      frame_charge_q  <= '0;
      frame_count_q   <= '0;
      frame_up_q      <= 1'b0;
      frame_sym_q     <= 1'b0;
      frame_writing_q <= 1'b0;
      crc_q           <= '0;
    end else begin
      if (dec_start_q) begin
        frame_q         <= 1'b1;
        frame_seq_q     <= dec_data_q[SeqLsb+:SeqWidth];
        frame_bytes_q   <= dec_bytes_q;
        frame_first_q   <= dec_data_q[FirstBit];
        frame_last_q    <= dec_data_q[LastBit];
        frame_words_q   <= dec_words_q;
        frame_charge_q  <= dec_charge_q;
        frame_count_q   <= '0;
        frame_up_q      <= (state_i == LinkUp);
        frame_sym_q     <= dec_err_q;
        frame_writing_q <= 1'b0;
        crc_q           <= Crc32StartTerms ^ dec_terms_q;
      end else if (close) begin
        frame_q         <= 1'b0;
        frame_writing_q <= 1'b0;
      end else if (in_frame_payload) begin
        if (frame_count_q != CountMax) begin
          frame_count_q <= frame_count_q + 1'b1;
        end
        frame_sym_q <= frame_sym_q || dec_err_q;
        crc_q       <= crc32_state_terms(crc_q) ^ dec_terms_q;
        if (first_payload) begin
          frame_writing_q <= write_start;
        end
      end

      if (dec_start_q || dec_other_q || session_i) begin
        run_q <= 1'b0;
      end else if (stray || close_cut) begin
        run_q <= 1'b1;
      end
    end
  end

  // BUFFER WRITES
  logic      wr_q;
  buf_addr_t wr_addr_q;
  logic      release_late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q        <= 1'b0;
      wr_addr_q   <= '0;
      wr_cursor_q <= '0;
      wr_ptr_q    <= '0;
    end else begin
      wr_q <= write_word;
      if (write_word) begin
        wr_addr_q   <= wr_cursor_q;
        wr_cursor_q <= cursor_next;
      end else if (release_early || release_late || commit_drop) begin
        wr_cursor_q <= wr_ptr_q;
      end
      if (commit_fire) begin
        wr_ptr_q <= wr_cursor_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    buf_wr_data_o <= dec_data_q;
  end

  assign buf_wr_o = wr_q;
  assign buf_wr_addr_o = wr_addr_q;

  // CONTROL WORDS
  logic     ctrl_good;
  logic     ctrl_heard;
  rx_ctrl_t rx_ctrl_q;
  logic     ctrl_error_q;

  assign ctrl_good  = dec_other_q && !dec_err_q && dec_known_q && (dec_syndrome_q == '0);
  assign ctrl_heard = (state_i != LinkDown);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_ctrl_q    <= '0;
      ctrl_error_q <= 1'b0;
    end else begin
      rx_ctrl_q.afc      <= ctrl_heard && ctrl_good && dec_afc_q;
      rx_ctrl_q.nac      <= ctrl_heard && ctrl_good && dec_nac_q;
      rx_ctrl_q.init     <= ctrl_heard && ctrl_good && dec_init_q;
      rx_ctrl_q.seq      <= dec_data_q[SeqLsb+:SeqWidth];
      rx_ctrl_q.limit    <= dec_data_q[LimitLsb+:CreditWidth];
      rx_ctrl_q.buf_size <= dec_data_q[BufSizeLsb+:CreditWidth];
      rx_ctrl_q.heard    <= dec_data_q[HeardBit];
      rx_ctrl_q.phase    <= dec_data_q[PhaseLsb+:PhaseWidth];
      rx_ctrl_q.echo     <= dec_data_q[EchoLsb+:PhaseWidth];
      ctrl_error_q       <= ctrl_heard && dec_other_q && !ctrl_good;
    end
  end

  assign rx_ctrl_o = rx_ctrl_q;

  // END CHECK
  // The received CRC is compared in a stage of its own, and the sort uses a
  // difference taken when the end word arrived, when the expected number no
  // longer moves for this frame.
  logic                chk_valid_q;
  logic                chk_stray_q;
  logic                chk_cut_q;
  logic                chk_broken_q;
  logic                chk_end_q;
  logic                chk_sym_q;
  logic                chk_up_q;
  logic                chk_written_q;
  logic                chk_len_ok_q;
  seq_t                chk_diff_q;
  seq_t                chk_seq_q;
  logic         [31:0] chk_crc_calc_q;
  logic         [31:0] chk_crc_recv_q;
  bytes_t              chk_bytes_q;
  logic                chk_first_q;
  logic                chk_last_q;
  frame_words_t        chk_charge_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_valid_q    <= 1'b0;
      chk_stray_q    <= 1'b0;
      chk_cut_q      <= 1'b0;
      chk_broken_q   <= 1'b0;
      chk_end_q      <= 1'b0;
      chk_sym_q      <= 1'b0;
      chk_up_q       <= 1'b0;
      chk_written_q  <= 1'b0;
      chk_len_ok_q   <= 1'b0;
      chk_diff_q     <= '0;
      chk_seq_q      <= '0;
      chk_crc_calc_q <= '0;
      chk_crc_recv_q <= '0;
      chk_bytes_q    <= '0;
      chk_first_q    <= 1'b0;
      chk_last_q     <= 1'b0;
      chk_charge_q   <= '0;
    end else begin
      chk_valid_q    <= close || stray;
      chk_stray_q    <= stray;
      chk_cut_q      <= close_cut;
      chk_broken_q   <= close_broken;
      chk_end_q      <= close_end;
      chk_sym_q      <= frame_sym_q || (close_end && dec_err_q);
      chk_up_q       <= frame_up_q;
      chk_written_q  <= close_end && frame_writing_q;
      chk_len_ok_q   <= (frame_count_q == frame_words_q);
      chk_diff_q     <= expected_q - frame_seq_q;
      chk_seq_q      <= frame_seq_q;
      chk_crc_calc_q <= crc_q;
      chk_crc_recv_q <= dec_data_q[31:0];
      chk_bytes_q    <= frame_bytes_q;
      chk_first_q    <= frame_first_q;
      chk_last_q     <= frame_last_q;
      chk_charge_q   <= frame_charge_q;
    end
  end

  logic crc_ok;
  logic seq_match;
  logic seq_duplicate;
  logic bad_crc;
  logic bad_form;
  logic to_discard;
  logic to_crc;
  logic to_frame;
  logic to_commit;
  logic to_duplicate;
  logic to_seq;

  assign crc_ok = (chk_crc_calc_q == chk_crc_recv_q);
  assign seq_match = (chk_diff_q == '0);
  assign seq_duplicate = !seq_match && (chk_diff_q <= DuplicateSpan);
  assign bad_crc = chk_sym_q || (chk_end_q && !crc_ok);
  assign bad_form = chk_broken_q || !chk_len_ok_q;

  always_comb begin
    to_discard   = 1'b0;
    to_crc       = 1'b0;
    to_frame     = 1'b0;
    to_commit    = 1'b0;
    to_duplicate = 1'b0;
    to_seq       = 1'b0;
    if (chk_valid_q && !chk_stray_q) begin
      if (chk_cut_q || !chk_up_q) begin
        to_discard = 1'b1;
      end else if (bad_crc) begin
        to_crc = 1'b1;
      end else if (bad_form) begin
        to_frame = 1'b1;
      end else if (seq_match) begin
        // A good frame with the expected number that was not written had no room.
        to_commit = chk_written_q;
        to_frame  = !chk_written_q;
      end else if (seq_duplicate) begin
        to_duplicate = 1'b1;
      end else begin
        to_seq = 1'b1;
      end
    end
  end

  assign release_late = chk_written_q && !to_commit;

  // RESULT
  logic         res_commit_q;
  logic         res_duplicate_q;
  logic         res_seq_q;
  logic         res_crc_q;
  logic         res_frame_q;
  logic         res_discard_q;
  logic         res_stray_q;
  seq_t         res_number_q;
  bytes_t       res_bytes_q;
  logic         res_first_q;
  logic         res_last_q;
  frame_words_t res_charge_q;
  logic         res_frame_any;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_commit_q    <= 1'b0;
      res_duplicate_q <= 1'b0;
      res_seq_q       <= 1'b0;
      res_crc_q       <= 1'b0;
      res_frame_q     <= 1'b0;
      res_discard_q   <= 1'b0;
      res_stray_q     <= 1'b0;
      res_number_q    <= '0;
      res_bytes_q     <= '0;
      res_first_q     <= 1'b0;
      res_last_q      <= 1'b0;
      res_charge_q    <= '0;
    end else begin
      res_commit_q    <= to_commit;
      res_duplicate_q <= to_duplicate;
      res_seq_q       <= to_seq;
      res_crc_q       <= to_crc;
      res_frame_q     <= to_frame;
      res_discard_q   <= to_discard;
      res_stray_q     <= chk_valid_q && chk_stray_q;
      res_number_q    <= chk_seq_q;
      res_bytes_q     <= chk_bytes_q;
      res_first_q     <= chk_first_q;
      res_last_q      <= chk_last_q;
      res_charge_q    <= chk_charge_q;
    end
  end

  // Nothing is committed or reported as bad in the cycle the link goes down.
  assign live = (state_i == LinkUp) && !flush_i;
  assign commit_fire = res_commit_q && live;
  assign commit_drop = res_commit_q && !live;
  assign res_frame_any = res_commit_q || res_duplicate_q || res_seq_q || res_crc_q || res_frame_q;

  assign commit_valid_o = commit_fire;
  assign commit_bytes_o = res_bytes_q;
  assign commit_first_o = res_first_q;
  assign commit_last_o = res_last_q;
  assign frame_bad_o = live && (res_seq_q || res_crc_q || res_frame_q || res_stray_q);
  assign duplicate_o = live && res_duplicate_q;

  // SEQUENCE AND TAIL
  logic [TailWidth-1:0] tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q      <= '0;
      expected_plus_q <= seq_t'(1);
      tail_q          <= '0;
    end else begin
      if (session_i) begin
        expected_q      <= '0;
        expected_plus_q <= seq_t'(1);
      end else if (commit_fire) begin
        expected_q      <= expected_plus_q;
        expected_plus_q <= expected_plus_q + 1'b1;
      end
      if (flush_i) begin
        tail_q <= '0;
      end else if (commit_fire) begin
        if (res_last_q) begin
          tail_q <= '0;
        end else if (tail_q != TailMax) begin
          tail_q <= tail_q + 1'b1;
        end
      end
    end
  end

  assign expected_seq_o = expected_q;
  assign tail_frames_o  = tail_q;

  // FREE SPACE
  // A frame reserves its charge when its first word is written, so the next
  // frame sees it before the commit. Frees and returns are summed a cycle ahead.
  credit_t delta_q;
  credit_t give_back;
  credit_t take;

  always_comb begin
    give_back = free_valid_i ? free_charge_i : '0;
    take = '0;
    if (reserve) begin
      take = -credit_t'(frame_charge_q);
    end else if (release_early) begin
      take = credit_t'(frame_charge_q);
    end else if (release_late) begin
      take = credit_t'(chk_charge_q);
    end else if (commit_drop) begin
      take = credit_t'(res_charge_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delta_q        <= '0;
      free_q         <= BufCharge;
      start_return_q <= 1'b0;
      start_late_q   <= 1'b0;
      need_early_q   <= '0;
      need_late_q    <= '0;
    end else begin
      delta_q        <= give_back + take;
      free_q         <= free_q + delta_q;
      start_return_q <= dec_start_q && (release_early || release_late);
      start_late_q   <= release_late;
      need_early_q   <= credit_t'(dec_charge_q) - credit_t'(frame_charge_q);
      need_late_q    <= credit_t'(dec_charge_q) - credit_t'(chk_charge_q);
    end
  end

  // EVENTS
  always_comb begin
    events_o                  = '0;
    events_o.frame_committed  = commit_fire;
    events_o.crc_error        = live && res_crc_q;
    events_o.frame_error      = live && (res_frame_q || res_stray_q);
    events_o.seq_error        = live && res_seq_q;
    events_o.duplicate        = live && res_duplicate_q;
    events_o.ctrl_error       = ctrl_error_q;
    events_o.nac_received     = rx_ctrl_q.nac;
    events_o.afc_received     = rx_ctrl_q.afc;
    events_o.rx_discard_frame = res_discard_q || (!live && res_frame_any);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); free_not_negative_a :
  assert property (free_q <= BufCharge);

  commit_in_order_a :
  assert property (commit_valid_o |-> res_number_q == expected_q);

  commit_advances_a :
  assert property (commit_valid_o |=> expected_seq_o == $past(expected_seq_o) + 1'b1);

  commit_spacing_a :
  assert property (commit_valid_o |=> !commit_valid_o ##1 !commit_valid_o);

  no_commit_at_flush_a :
  assert property (flush_i |-> !commit_valid_o);

  write_within_reservation_a :
  assert property (write_word |-> frame_count_q < frame_words_q && frame_words_q <= frame_charge_q);

  free_changes_alone_a :
  assert property ($onehot0({reserve, release_early, release_late, commit_drop}));

  commit_after_write_a :
  assert property (commit_valid_o |-> !buf_wr_o);

  up_only_reports_a :
  assert property (frame_bad_o || duplicate_o |-> state_i == LinkUp);

  ctrl_one_kind_a :
  assert property ($onehot0({rx_ctrl_o.afc, rx_ctrl_o.nac, rx_ctrl_o.init}));

  ctrl_not_in_down_a :
  assert property (rx_ctrl_o.afc || rx_ctrl_o.nac || rx_ctrl_o.init |-> $past(state_i) != LinkDown);
`endif

endmodule
