// Lamongan-LL tile covergroups

module lmg_tb_cover
  import lmg_pkg::*;
#(
  parameter lmg_cfg_t Cfg = LmgCfgDefault,
  parameter type axis_req_t = lmg_axis_req_t,
  parameter type axis_rsp_t = lmg_axis_rsp_t
) (
  input logic                         clk,
  input axis_req_t [NumPorts-1:0]     m_axis_req,
  input axis_rsp_t [NumPorts-1:0]     m_axis_rsp
);

  localparam int unsigned CodeSymbols = FlitBytes / NumCodewords;

  typedef enum int {
    GbnNakThirdReplay,
    GbnTimerThirdReplay,
    GbnNinthNak,
    GbnTimerQueueFull,
    GbnRewind
  } gbn_cause_e;

  typedef enum int {
    SideTransmit,
    SideReceive
  } side_e;

  typedef enum int {
    RecoveryReexecute,
    RecoveryPoisonSecondFailure,
    RecoveryPoisonBadChecksum
  } recovery_e;

  // Received flit headers
  covergroup cg_rx_header with function sample(logic data, lmg_ack_e ack_type, logic resync,
                                                logic [1:0] credit_vc);
    cp_kind: coverpoint data {
      bins null_flit = {1'b0};
      bins data_flit = {1'b1};
    }
    cp_ack: coverpoint ack_type {
      bins ack = {AckAck};
      bins nak = {AckNak};
    }
    cp_resync: coverpoint resync {
      bins normal = {1'b0};
      bins resync = {1'b1};
    }
    cp_credit_vc: coverpoint credit_vc {
      bins vc[] = {[0:NumVcs-1]};
    }
    x_kind_ack: cross cp_kind, cp_ack;
  endgroup

  // NAK queue use at each NAK or timer operation
  covergroup cg_nak_queue with function sample(int unsigned used, logic full);
    cp_used: coverpoint used {
      bins empty = {0};
      bins one = {1};
      bins two_to_seven = {[2:7]};
      bins eight_and_over = {[NakQueueDepth:15]};
    }
    cp_full: coverpoint full {
      bins full = {1'b1};
    }
  endgroup

  // Go-back-N pass starts
  covergroup cg_go_back_n with function sample(gbn_cause_e cause);
    cp_cause: coverpoint cause {
      bins nak_third_replay = {GbnNakThirdReplay};
      bins timer_third_replay = {GbnTimerThirdReplay};
      bins ninth_nak = {GbnNinthNak};
      bins timer_queue_full = {GbnTimerQueueFull};
      bins rewind = {GbnRewind};
    }
  endgroup

  // Data flits across the sequence wrap
  covergroup cg_seq_wrap with function sample(side_e side);
    cp_side: coverpoint side {
      bins transmit = {SideTransmit};
      bins receive = {SideReceive};
    }
  endgroup

  // Flits held in the reorder buffer when a data flit is accepted
  covergroup cg_reorder with function sample(int unsigned held);
    cp_held: coverpoint held {
      bins empty = {0};
      bins one_to_15 = {[1:15]};
      bins from_16_to_127 = {[16:127]};
      bins from_128 = {[128:WindowFlits]};
    }
  endgroup

  // Corrected symbol, byte 4k + j of the flit for symbol k of codeword j
  covergroup cg_fec_position with function sample(int unsigned codeword, int unsigned symbol);
    cp_codeword: coverpoint codeword {
      bins codeword[] = {[0:NumCodewords-1]};
    }
    cp_symbol: coverpoint symbol {
      bins header_desc = {[0:3]};
      bins first_half_slots = {[4:31]};
      bins second_half_slots = {[32:59]};
      bins crc = {[60:61]};
      bins parity = {[62:63]};
    }
    x_codeword_symbol: cross cp_codeword, cp_symbol;
  endgroup

  // Delivered messages by VC and length in granules
  covergroup cg_vc_mix with function sample(int unsigned vc, int unsigned granules);
    cp_vc: coverpoint vc {
      bins vc[] = {[0:NumVcs-1]};
    }
    cp_length: coverpoint granules {
      bins one = {1};
      bins two_to_8 = {[2:8]};
      bins nine_to_31 = {[9:31]};
      bins full = {MaxMsgGranules};
    }
    x_vc_length: cross cp_vc, cp_length;
  endgroup

  cg_rx_header     rx_header_cov = new();
  cg_nak_queue     nak_queue_cov = new();
  cg_go_back_n     go_back_n_cov = new();
  cg_seq_wrap      seq_wrap_cov = new();
  cg_reorder       reorder_cov = new();
  cg_fec_position  fec_position_cov = new();
  cg_vc_mix        vc_mix_cov = new();

  function automatic int unsigned one_hot_index(input logic [CodeSymbols-1:0] select);
    for (int unsigned k = 0; k < CodeSymbols; k++) begin
      if (select[k]) return k;
    end
    return 0;
  endfunction

  for (genvar p = 0; p < NumPorts; p++) begin : g_port_cover
    int unsigned granules_q;

    // Sample received headers
    always @(posedge clk) begin
      if (g_port[p].u_port.rx_ctl.valid) begin
        rx_header_cov.sample(g_port[p].u_port.rx_ctl.header.data,
                             g_port[p].u_port.rx_ctl.header.ack_type,
                             g_port[p].u_port.rx_ctl.header.resync,
                             g_port[p].u_port.rx_ctl.header.credit_vc);
      end
    end

    // Sample NAK queue operations and go-back-N starts
    always @(posedge clk) begin
      if (g_port[p].u_port.u_replay.op_valid) begin
        nak_queue_cov.sample(int'(g_port[p].u_port.u_replay.queue_used),
                             g_port[p].u_port.u_replay.queue_full);
      end
      if (g_port[p].u_port.u_replay.gbn_start) begin
        if (g_port[p].u_port.u_replay.op_exhausted) begin
          go_back_n_cov.sample(g_port[p].u_port.u_replay.nak_op ? GbnNakThirdReplay
                                                               : GbnTimerThirdReplay);
        end else begin
          go_back_n_cov.sample(g_port[p].u_port.u_replay.nak_op ? GbnNinthNak
                                                               : GbnTimerQueueFull);
        end
      end
      if (g_port[p].u_port.u_replay.link.rewind) begin
        go_back_n_cov.sample(GbnRewind);
      end
    end

    // Sample the sequence wrap on both sides
    always @(posedge clk) begin
      if (g_port[p].u_port.u_replay.new_go && g_port[p].u_port.u_replay.new_flit.seq == '1) begin
        seq_wrap_cov.sample(SideTransmit);
      end
      if ((g_port[p].u_port.u_rx_order.u_reorder.straight ||
           g_port[p].u_port.u_rx_order.u_reorder.drain) &&
          g_port[p].u_port.u_rx_order.u_reorder.release_q == '1) begin
        seq_wrap_cov.sample(SideReceive);
      end
    end

    // Sample reorder occupancy per accepted data flit
    always @(posedge clk) begin
      if (g_port[p].u_port.u_rx_order.u_reorder.accept) begin
        reorder_cov.sample($countones(g_port[p].u_port.u_rx_order.u_reorder.held_q));
      end
    end

    // Sample every symbol that the decoder corrects
    always @(posedge clk) begin
      if (g_port[p].u_port.u_fec_dec.g_decode.s3_valid && g_port[p].u_port.u_fec_dec.g_decode.apply &&
          g_port[p].u_port.u_fec_dec.g_decode.s3_correctable != '0) begin
        for (int unsigned j = 0; j < NumCodewords; j++) begin
          if (g_port[p].u_port.u_fec_dec.g_decode.s3_correctable[j]) begin
            fec_position_cov.sample(j, one_hot_index(g_port[p].u_port.u_fec_dec.g_decode.s3_select[j]));
          end
        end
      end
    end

    // Count granules of each delivered message
    always @(posedge clk) begin
      if (m_axis_req[p].tvalid && m_axis_rsp[p].tready) begin
        int unsigned granules;
        granules = m_axis_req[p].tuser[TuserStart] ? 0 : granules_q;
        granules += ($countones(m_axis_req[p].tkeep) + GranuleBytes - 1) / GranuleBytes;
        if (m_axis_req[p].tlast) begin
          vc_mix_cov.sample(int'(m_axis_req[p].tuser[TuserVcLsb+:2]), granules);
          granules = 0;
        end
        granules_q <= granules;
      end
    end
  end

  // Reduction results and recovery. The engine is missing from the link build's file list, and
  // a dotted reference into a missing module fails even in a branch that is not generated.
`ifndef LMG_BUILD_LINK
  if (Cfg.EnableReduction) begin : g_red_cover
    covergroup cg_red_result with function sample(lmg_fmt_e fmt, lmg_op_e op, int unsigned ranks);
      cp_fmt: coverpoint fmt {
        bins fp32 = {FmtFp32};
        bins bf16 = {FmtBf16};
        bins int32 = {FmtInt32};
      }
      cp_op: coverpoint op {
        bins sum = {OpSum};
        bins min = {OpMin};
        bins max = {OpMax};
      }
      cp_ranks: coverpoint ranks {
        bins ranks[] = {[2:MaxRanks]};
      }
      x_fmt_op_ranks: cross cp_fmt, cp_op, cp_ranks;
    endgroup

    covergroup cg_red_recovery with function sample(recovery_e event_kind);
      cp_event: coverpoint event_kind {
        bins reexecute_residue = {RecoveryReexecute};
        bins poison_second_failure = {RecoveryPoisonSecondFailure};
        bins poison_bad_checksum = {RecoveryPoisonBadChecksum};
      }
    endgroup

    cg_red_result   red_result_cov = new();
    cg_red_recovery red_recovery_cov = new();

    // Sample each chunk that leaves the checks, and each retry
    always @(posedge clk) begin
      if (g_red.u_red_engine.u_out.accept) begin
        red_result_cov.sample(g_red.u_red_engine.u_out.check_tag_q.fmt,
                              g_red.u_red_engine.u_out.check_tag_q.op,
                              int'(g_red.u_red_engine.u_out.check_tag_q.ranks));
        if (g_red.u_red_engine.u_out.error) begin
          red_recovery_cov.sample(RecoveryPoisonSecondFailure);
        end
        if (g_red.u_red_engine.u_out.check_tag_q.poison) begin
          red_recovery_cov.sample(RecoveryPoisonBadChecksum);
        end
      end
      if (g_red.u_red_engine.u_out.current && g_red.u_red_engine.u_out.retry &&
          g_red.u_red_engine.u_out.check_error_q) begin
        red_recovery_cov.sample(RecoveryReexecute);
      end
    end

    // Keep both handles read, as below
    final begin
      if (red_result_cov == null || red_recovery_cov == null) begin
        $error("lmg_tb_cover: reduction covergroup not constructed");
      end
    end
  end
`endif

  // Key slot switches seen on data flits
  if (Cfg.EnableSec) begin : g_sec_cover
    covergroup cg_key_switch with function sample(side_e side, logic slot);
      cp_side: coverpoint side {
        bins transmit = {SideTransmit};
        bins receive = {SideReceive};
      }
      cp_to_slot: coverpoint slot {
        bins to_slot0 = {1'b0};
        bins to_slot1 = {1'b1};
      }
      x_side_slot: cross cp_side, cp_to_slot;
    endgroup

    cg_key_switch key_switch_cov = new();

    for (genvar p = 0; p < NumPorts; p++) begin : g_port_key
      logic tx_slot_q;
      logic rx_slot_q;

      // Compare each data flit with the last one since the re-initialization
      always @(posedge clk) begin
        if (!g_port[p].u_port.rst_n || g_port[p].u_port.link.reinit) begin
          tx_slot_q <= 1'b0;
          rx_slot_q <= 1'b0;
        end else begin
          if (g_port[p].u_port.u_replay.new_go) begin
            if (g_port[p].u_port.u_replay.new_flit.body.key_slot != tx_slot_q) begin
              key_switch_cov.sample(SideTransmit, g_port[p].u_port.u_replay.new_flit.body.key_slot);
            end
            tx_slot_q <= g_port[p].u_port.u_replay.new_flit.body.key_slot;
          end
          if (g_port[p].u_port.u_rx_order.u_reorder.accept) begin
            if (g_port[p].u_port.u_rx_order.u_reorder.header.key_slot != rx_slot_q) begin
              key_switch_cov.sample(SideReceive, g_port[p].u_port.u_rx_order.u_reorder.header.key_slot);
            end
            rx_slot_q <= g_port[p].u_port.u_rx_order.u_reorder.header.key_slot;
          end
        end
      end
    end

    // Keep the handle read, as below
    final begin
      if (key_switch_cov == null) begin
        $error("lmg_tb_cover: key switch covergroup not constructed");
      end
    end
  end

  // Read every handle at the end. A covergroup whose handle is never read is freed early by
  // the simulator (5.052), and its bins are then written with stale counts instead of zero.
  final begin
    if (rx_header_cov == null || nak_queue_cov == null || go_back_n_cov == null ||
        seq_wrap_cov == null || reorder_cov == null || fec_position_cov == null ||
        vc_mix_cov == null) begin
      $error("lmg_tb_cover: covergroup not constructed");
    end
  end

endmodule
