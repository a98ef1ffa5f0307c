// Lamongan-LL two-tile testbench

`timescale 1ps / 1ps

`ifndef LMG_TB_CFG
`define LMG_TB_CFG LmgCfgDefault
`endif

module tb_top;
  import lmg_pkg::*;
  import lmg_tb_pkg::*;

  localparam lmg_cfg_t TbCfg = `LMG_TB_CFG;
  localparam int TileA = 0;
  localparam int TileB = 1;
  localparam time ClkHalf = 1040ps;
  localparam time PclkHalf = 3571ps;

  // Register map
  localparam int RegId = 'h000;
  localparam int RegBuild = 'h004;
  localparam int RegIrqSummary = 'h008;
  localparam int RegScratch = 'h00C;
  localparam int PortBase = 'h1000;
  localparam int PortStride = 'h400;
  localparam int RegPortCtrl = 'h000;
  localparam int RegVcWeight = 'h004;
  localparam int RegReplay = 'h008;
  localparam int RegHeartbeat = 'h00C;
  localparam int RegErrorWindow = 'h010;
  localparam int RegLockLoss = 'h014;
  localparam int RegTraining = 'h018;
  localparam int RegStatus = 'h020;
  localparam int RegSeq = 'h024;
  localparam int RegIrqStatus = 'h030;
  localparam int RegIrqEnable = 'h034;
  localparam int RegCounterClear = 'h038;
  localparam int RegCounter0 = 'h040;
  localparam int RedBase = 'h4000;
  localparam int RegRedCtrl = 'h000;
  localparam int RegRedPortMask = 'h004;
  localparam int RegRedInject = 'h008;
  localparam int RegRedDiscards = 'h010;
  localparam int RegRedChecksums = 'h014;
  localparam int RegRedResidues = 'h018;
  localparam int RegRedPoisoned = 'h01C;
  localparam int RegRedResults = 'h020;
  localparam int RegRedCtx = 'h2000;
  localparam int CtxStride = 'h20;
  localparam int SecBase = 'h8000;
  localparam int SecStride = 'h1000;
  localparam int RegSecCtrl = 'h000;
  localparam int RegSecStatus = 'h004;
  localparam int RegSecTagErrors = 'h008;
  localparam int RegSecIrqStatus = 'h00C;
  localparam int RegSecSlot = 'h100;
  localparam int SecSlotStride = 'h40;
  localparam int RegSecSalt = 'h20;
  localparam int RegSecLoad = 'h24;
  localparam int SecTxSlot0 = 0;
  localparam int SecRxSlot0 = 2;
  localparam logic [31:0] IdValue = 32'h4C4D_474C;
  localparam logic [31:0] CtrlEnable = 32'h1;
  localparam logic [31:0] CtrlEngine = 32'h4;
  localparam logic [31:0] CtrlRetrain = 32'h8;

  // Clocks, resets and tile ports
  logic clk;
  logic pclk;
  logic [NumTiles-1:0] rst_n;
  logic [NumTiles-1:0] presetn;
  logic [NumPorts-1:0][NumLanes-1:0][LaneBits-1:0] tx_lane_data[NumTiles];
  logic [NumPorts-1:0][NumLanes-1:0] tx_lane_valid[NumTiles];
  logic [NumPorts-1:0][NumLanes-1:0][LaneBits-1:0] rx_lane_data[NumTiles];
  logic [NumPorts-1:0][NumLanes-1:0] rx_lane_valid[NumTiles];
  lmg_axis_req_t [NumPorts-1:0] s_axis_req[NumTiles];
  lmg_axis_rsp_t [NumPorts-1:0] s_axis_rsp[NumTiles];
  logic [NumPorts-1:0][NumVcs-1:0] s_vc_ready[NumTiles];
  lmg_axis_req_t [NumPorts-1:0] m_axis_req[NumTiles];
  lmg_axis_rsp_t [NumPorts-1:0] m_axis_rsp[NumTiles];
  logic [NumPorts-1:0][NumVcs-1:0] m_vc_ready[NumTiles];
  logic irq[NumTiles];

  lmg_apb_if apb_a (.pclk(pclk));
  lmg_apb_if apb_b (.pclk(pclk));

  lmg_tile #(
    .Cfg(TbCfg)
  ) u_tile_a (
    .clk(clk),
    .rst_n(rst_n[TileA]),
    .pclk(pclk),
    .presetn(presetn[TileA]),
    .rx_lane_data(rx_lane_data[TileA]),
    .rx_lane_valid(rx_lane_valid[TileA]),
    .tx_lane_data(tx_lane_data[TileA]),
    .tx_lane_valid(tx_lane_valid[TileA]),
    .s_axis_req(s_axis_req[TileA]),
    .s_axis_rsp(s_axis_rsp[TileA]),
    .s_vc_ready(s_vc_ready[TileA]),
    .m_axis_req(m_axis_req[TileA]),
    .m_axis_rsp(m_axis_rsp[TileA]),
    .m_vc_ready(m_vc_ready[TileA]),
    .apb_req(apb_a.req),
    .apb_rsp(apb_a.rsp),
    .irq(irq[TileA])
  );

  lmg_tile #(
    .Cfg(TbCfg)
  ) u_tile_b (
    .clk(clk),
    .rst_n(rst_n[TileB]),
    .pclk(pclk),
    .presetn(presetn[TileB]),
    .rx_lane_data(rx_lane_data[TileB]),
    .rx_lane_valid(rx_lane_valid[TileB]),
    .tx_lane_data(tx_lane_data[TileB]),
    .tx_lane_valid(tx_lane_valid[TileB]),
    .s_axis_req(s_axis_req[TileB]),
    .s_axis_rsp(s_axis_rsp[TileB]),
    .s_vc_ready(s_vc_ready[TileB]),
    .m_axis_req(m_axis_req[TileB]),
    .m_axis_rsp(m_axis_rsp[TileB]),
    .m_vc_ready(m_vc_ready[TileB]),
    .apb_req(apb_b.req),
    .apb_rsp(apb_b.rsp),
    .irq(irq[TileB])
  );

  // Covergroups of every tile
  bind lmg_tile lmg_tb_cover #(
    .Cfg(Cfg),
    .axis_req_t(lmg_axis_req_t),
    .axis_rsp_t(lmg_axis_rsp_t)
  ) u_cover (
    .clk(clk),
    .m_axis_req(m_axis_req),
    .m_axis_rsp(m_axis_rsp)
  );

  // Testbench components
  lmg_axis_source src[NumTiles][NumPorts];
  lmg_axis_sink snk[NumTiles][NumPorts];
  lmg_channel chan[NumTiles][NumPorts];
  lmg_accel accel[NumPorts];
  lmg_apb_agent apb[NumTiles];
  lmg_scoreboard sb;
  lmg_red_model red;
  lmg_latency_probe probe;
  lmg_iv_tracker iv;
  lmg_lost_model lost;
  lmg_rng test_rng;
  bit tb_ready;
  longint cycle;
  longint seed;
  string test_name;
  longint max_cycles;
  longint stall_limit;
  longint last_progress;
  longint last_progress_cycle;
  longint mid_stalls;
  bit test_done;
  bit test_go;        // the testbench is set up; the process of the named test starts
  bit test_started;   // a test process matched the name
  bit test_returned;  // that process returned
  int reset_cycles[NumTiles];
  bit sec_keys_loaded;
  bit sec_rekey_pending;
  int sec_hold_cycles;
  bit sec_strict_on_link;
  longint sec_loads;
  localparam lmg_counter_e CntIdle[5] = '{CntNakSent, CntNakReceived, CntReplay, CntTimerExpiry, CntGoBackN};

  // Clocks
  initial begin
    clk = 1'b0;
    forever #(ClkHalf) clk = !clk;
  end

  initial begin
    pclk = 1'b0;
    #(1333ps);
    forever #(PclkHalf) pclk = !pclk;
  end

  // Per-cycle agents, channels and reset-time checks
  /* verilator lint_off BLKSEQ */  // testbench state shared with the test tasks
  always @(posedge clk) begin : cycle_step
    lmg_axis_req_t sreq;
    lmg_axis_rsp_t mrsp;
    logic [NumVcs-1:0] mvr;
    logic [NumLanes-1:0][LaneBits-1:0] lane_data;
    logic [NumLanes-1:0] lane_valid;
    lmg_axis_req_t [NumPorts-1:0] s_axis_next[NumTiles];
    lmg_axis_rsp_t [NumPorts-1:0] m_axis_next[NumTiles];
    logic [NumPorts-1:0][NumVcs-1:0] m_vc_next[NumTiles];
    logic [NumPorts-1:0][NumLanes-1:0][LaneBits-1:0] lane_data_next[NumTiles];
    logic [NumPorts-1:0][NumLanes-1:0] lane_valid_next[NumTiles];
    if (tb_ready) begin
      cycle++;
      for (int t = 0; t < NumTiles; t++) begin
        reset_cycles[t] = rst_n[t] !== 1'b1 ? reset_cycles[t] + 1 : 0;
      end
      for (int t = 0; t < NumTiles; t++) begin
        for (int p = 0; p < NumPorts; p++) begin
          // Flops that start in random state see the reset only from the first edge on
          if (reset_cycles[t] > 1) begin
            if (s_axis_rsp[t][p].tready === 1'b1) begin
              lmg_tb_log::fail($sformatf("tile %0d s_axis %0d: TREADY high in core reset", t, p));
            end
            if (m_axis_req[t][p].tvalid === 1'b1) begin
              lmg_tb_log::fail($sformatf("tile %0d m_axis %0d: TVALID high in core reset", t, p));
            end
            if (s_vc_ready[t][p] !== '0) begin
              lmg_tb_log::fail($sformatf("tile %0d s_vc_ready %0d: high in core reset", t, p));
            end
          end
          src[t][p].step(cycle, s_vc_ready[t][p], s_axis_rsp[t][p], sreq);
          s_axis_next[t][p] = sreq;
          snk[t][p].step(cycle, rst_n[t] === 1'b1, m_axis_req[t][p], mrsp, mvr);
          m_axis_next[t][p] = mrsp;
          m_vc_next[t][p] = mvr;
          chan[t][p].step(cycle, tx_lane_data[t][p], tx_lane_valid[t][p], lane_data, lane_valid);
          lane_data_next[1-t][p] = lane_data;
          lane_valid_next[1-t][p] = lane_valid;
        end
      end

      // Every port is driven on every edge, so each array is updated whole. Verilator queues an
      // indexed nonblocking write to an unpacked array and merges it under a mask, which is slow
      // at these widths.
      s_axis_req <= s_axis_next;
      m_axis_rsp <= m_axis_next;
      m_vc_ready <= m_vc_next;
      rx_lane_data <= lane_data_next;
      rx_lane_valid <= lane_valid_next;

      // Watchdog: progress while work is outstanding, and the run budget
      if (cycle % 64 == 0) begin
        longint progress;
        progress = sb.progress + red.results_checked + apb[0].completed + apb[1].completed;
        if (progress != last_progress || !busy()) begin
          last_progress = progress;
          last_progress_cycle = cycle;
        end else if (cycle - last_progress_cycle > stall_limit) begin
          report_outstanding();
          lmg_tb_log::fail($sformatf("watchdog: no progress for %0d cycles", cycle - last_progress_cycle));
        end
      end
      if (cycle > max_cycles) lmg_tb_log::fail($sformatf("watchdog: cycle budget of %0d exceeded", max_cycles));
    end
  end

  // Credit, receive-buffer and re-initialization probes of every port
  localparam int BufferGranules = int'(TbCfg.RxBufferGranules);
  logic [NumPorts-1:0][NumVcs-1:0][CreditBits-1:0] probe_credit[NumTiles];
  logic [NumPorts-1:0][NumVcs-1:0][11:0] probe_held[NumTiles];
  logic [NumPorts-1:0][NumVcs-1:0][11:0] probe_complete[NumTiles];
  logic [NumPorts-1:0] probe_reinit[NumTiles];
  logic [NumPorts-1:0] probe_active[NumTiles];

  for (genvar p = 0; p < NumPorts; p++) begin : g_probe
    assign probe_reinit[TileA][p] = u_tile_a.g_port[p].u_port.link.reinit;
    assign probe_reinit[TileB][p] = u_tile_b.g_port[p].u_port.link.reinit;
    assign probe_active[TileA][p] = u_tile_a.g_port[p].u_port.u_lsm.state == LinkActive;
    assign probe_active[TileB][p] = u_tile_b.g_port[p].u_port.u_lsm.state == LinkActive;
    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      assign probe_credit[TileA][p][v] = u_tile_a.g_port[p].u_port.u_tx_pack.u_credit.available[v];
      assign probe_credit[TileB][p][v] = u_tile_b.g_port[p].u_port.u_tx_pack.u_credit.available[v];
      assign probe_held[TileA][p][v] = u_tile_a.g_port[p].u_port.u_rx_order.g_vc[v].u_buffer.occupancy;
      assign probe_held[TileB][p][v] = u_tile_b.g_port[p].u_port.u_rx_order.g_vc[v].u_buffer.occupancy;
      assign probe_complete[TileA][p][v] = u_tile_a.g_port[p].u_port.u_rx_order.g_vc[v].u_buffer.tail_q -
                                           u_tile_a.g_port[p].u_port.u_rx_order.g_vc[v].u_buffer.rp_q;
      assign probe_complete[TileB][p][v] = u_tile_b.g_port[p].u_port.u_rx_order.g_vc[v].u_buffer.tail_q -
                                           u_tile_b.g_port[p].u_port.u_rx_order.g_vc[v].u_buffer.rp_q;
    end
  end

  // Link state probe of every port: the last resync stay, its length, the state after it and the
  // flits unacknowledged on entry
  logic [NumPorts-1:0][2:0] probe_state[NumTiles];
  logic [NumPorts-1:0][SeqBits-1:0] probe_unacked[NumTiles];
  bit [2:0] resync_seen[NumTiles][NumPorts];
  longint resync_stays[NumTiles][NumPorts];
  longint resync_entered[NumTiles][NumPorts];
  longint resync_left[NumTiles][NumPorts];
  bit [2:0] resync_next[NumTiles][NumPorts];
  int resync_unacked[NumTiles][NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_state_probe
    assign probe_state[TileA][p] = 3'(u_tile_a.g_port[p].u_port.u_lsm.state);
    assign probe_state[TileB][p] = 3'(u_tile_b.g_port[p].u_port.u_lsm.state);
    assign probe_unacked[TileA][p] = u_tile_a.g_port[p].u_port.u_replay.outstanding;
    assign probe_unacked[TileB][p] = u_tile_b.g_port[p].u_port.u_replay.outstanding;
  end

  /* verilator lint_off BLKSEQ */  // read by the test tasks
  always @(posedge clk) begin : resync_probe
    if (tb_ready) begin
      for (int t = 0; t < NumTiles; t++) begin
        for (int p = 0; p < NumPorts; p++) begin
          if (probe_state[t][p] == 3'(LinkResync) && resync_seen[t][p] != 3'(LinkResync)) begin
            resync_stays[t][p]++;
            resync_entered[t][p] = cycle;
            resync_unacked[t][p] = int'(probe_unacked[t][p]);
          end
          if (probe_state[t][p] != 3'(LinkResync) && resync_seen[t][p] == 3'(LinkResync)) begin
            resync_left[t][p] = cycle;
            resync_next[t][p] = probe_state[t][p];
          end
          resync_seen[t][p] = probe_state[t][p];
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // Go-back-N starts of every port of tile A, decoded as the go-back-N covergroup decodes them
  longint probe_gbn_timer_full[NumPorts];
  longint probe_gbn_nak_third[NumPorts];
  longint probe_gbn_other[NumPorts];
  int probe_gbn_queue_used[NumPorts];
  logic [NumPorts-1:0] probe_gbn_queue_full;

  for (genvar p = 0; p < NumPorts; p++) begin : g_gbn_probe
    initial begin
      probe_gbn_timer_full[p] = 0;
      probe_gbn_nak_third[p] = 0;
      probe_gbn_other[p] = 0;
    end

    always @(posedge clk) begin
      if (u_tile_a.g_port[p].u_port.u_replay.gbn_start) begin
        if (!u_tile_a.g_port[p].u_port.u_replay.op_exhausted && !u_tile_a.g_port[p].u_port.u_replay.nak_op) begin
          probe_gbn_timer_full[p]++;
          probe_gbn_queue_used[p] <= int'(u_tile_a.g_port[p].u_port.u_replay.queue_used);
          probe_gbn_queue_full[p] <= u_tile_a.g_port[p].u_port.u_replay.queue_full;
        end else if (u_tile_a.g_port[p].u_port.u_replay.op_exhausted && u_tile_a.g_port[p].u_port.u_replay.nak_op) begin
          probe_gbn_nak_third[p]++;
        end else begin
          probe_gbn_other[p]++;
        end
      end
    end
  end

  // Goodput probes of every port: tile A sends, tile B receives
  logic [NumPorts-1:0] probe_hole_wait;
  logic [NumPorts-1:0] probe_backlog;
  logic [NumPorts-1:0][SeqBits-1:0] probe_depth;
  logic [NumPorts-1:0] probe_window_full;
  logic [NumPorts-1:0][NumVcs-1:0] probe_start_ok;
  logic [NumPorts-1:0][NumVcs-1:0] probe_queued;

  for (genvar p = 0; p < NumPorts; p++) begin : g_goodput_probe
    assign probe_hole_wait[p] = u_tile_b.g_port[p].u_port.u_rx_order.u_reorder.read_q !=
                                u_tile_b.g_port[p].u_port.u_rx_order.u_reorder.top_q &&
                                !u_tile_b.g_port[p].u_port.u_rx_order.u_reorder.read_held;
    assign probe_backlog[p] = u_tile_b.g_port[p].u_port.u_rx_order.u_reorder.held_q != '0;
    assign probe_depth[p] = u_tile_b.g_port[p].u_port.u_rx_order.u_reorder.top_q -
                            u_tile_b.g_port[p].u_port.u_rx_order.u_reorder.release_q;
    assign probe_window_full[p] = !u_tile_a.g_port[p].u_port.u_tx_pack.u_gearbox.window_open;
    assign probe_start_ok[p] = u_tile_a.g_port[p].u_port.u_tx_pack.start_ok;
    assign probe_queued[p] = u_tile_a.g_port[p].u_port.u_tx_pack.head_valid[NumVcs-1:0];
  end

  // Count, per port, the cycles of a measurement window lost to each cause
  bit gp_count;
  longint gp_cycles;
  longint gp_hole[NumPorts];
  longint gp_backlog[NumPorts];
  longint gp_depth_sum[NumPorts];
  int gp_depth_max[NumPorts];
  longint gp_destroyed;
  longint gp_window_full[NumPorts];
  longint gp_credit_wait[NumPorts][NumVcs];
  longint gp_idle_complete[NumPorts];

  always @(posedge clk) begin : goodput_probe
    if (tb_ready && gp_count) begin
      gp_cycles++;
      for (int p = 0; p < NumPorts; p++) begin
        bit complete;
        if (probe_hole_wait[p]) gp_hole[p]++;
        if (probe_backlog[p]) gp_backlog[p]++;
        gp_depth_sum[p] += longint'(probe_depth[p]);
        if (int'(probe_depth[p]) > gp_depth_max[p]) gp_depth_max[p] = int'(probe_depth[p]);
        if (probe_window_full[p]) gp_window_full[p]++;
        complete = 1'b0;
        for (int v = 0; v < NumVcs; v++) begin
          if (probe_queued[p][v] && !probe_start_ok[p][v]) gp_credit_wait[p][v]++;
          if (probe_complete[TileB][p][v] != '0) complete = 1'b1;
        end
        if (complete && m_axis_req[TileB][p].tvalid !== 1'b1) gp_idle_complete[p]++;
      end
    end
  end

  function automatic void goodput_probe_clear();
    gp_cycles = 0;
    gp_destroyed = chan[TileA][0].destroyed_data;
    for (int p = 0; p < NumPorts; p++) begin
      gp_hole[p] = 0;
      gp_backlog[p] = 0;
      gp_depth_sum[p] = 0;
      gp_depth_max[p] = 0;
      gp_window_full[p] = 0;
      gp_idle_complete[p] = 0;
      for (int v = 0; v < NumVcs; v++) gp_credit_wait[p][v] = 0;
    end
  endfunction

  function automatic void goodput_probe_report(string what);
    lmg_tb_log::info($sformatf("goodput %s: %0d data flits destroyed A->B port 0 in the window", what,
                               chan[TileA][0].destroyed_data - gp_destroyed));
    for (int p = 0; p < NumPorts; p++) begin
      lmg_tb_log::info($sformatf("goodput %s port %0d over %0d cycles: reorder head on a hole %0d, reorder holds flits %0d, top - release mean %0.1f max %0d flits, window full %0d, message waiting for credit on VC 0..3 %0d %0d %0d %0d, m_axis idle with a complete message %0d",
                                 what, p, gp_cycles, gp_hole[p], gp_backlog[p],
                                 gp_cycles > 0 ? real'(gp_depth_sum[p]) / real'(gp_cycles) : 0.0, gp_depth_max[p], gp_window_full[p],
                                 gp_credit_wait[p][0], gp_credit_wait[p][1], gp_credit_wait[p][2], gp_credit_wait[p][3],
                                 gp_idle_complete[p]));
    end
  endfunction

  // Credit bounds while credit_watch is set: no gated credit and no receive buffer above the
  // buffer size, and while both ends are active, the sender's credit plus what the receiver
  // holds never exceeds it. Granules in flight count in neither, so the sum can only be lower.
  bit credit_watch;
  int keep_check_tile = -1;
  int reinit_seen[NumTiles][NumPorts];
  int kept_messages[NumTiles][NumPorts][NumVcs];
  int kept_granules[NumTiles][NumPorts][NumVcs];

  always @(posedge clk) begin : credit_monitor
    if (tb_ready && credit_watch) begin
      for (int t = 0; t < NumTiles; t++) begin
        for (int p = 0; p < NumPorts; p++) begin
          for (int v = 0; v < NumVcs; v++) begin
            int credit;
            int held;
            credit = int'(probe_credit[t][p][v]);
            held = int'(probe_held[t][p][v]);
            if (rst_n[t] === 1'b1 && credit > BufferGranules) begin
              lmg_tb_log::fail($sformatf("tile %s port %0d VC %0d: transmit credit %0d above the %0d-granule buffer",
                                         tile_name(t), p, v, credit, BufferGranules));
            end
            if (rst_n[t] === 1'b1 && held > BufferGranules) begin
              lmg_tb_log::fail($sformatf("tile %s port %0d VC %0d: receive buffer holds %0d granules, above %0d",
                                         tile_name(t), p, v, held, BufferGranules));
            end
            if (rst_n === '1 && probe_active[t][p] && probe_active[1-t][p] &&
                credit + int'(probe_held[1-t][p][v]) > BufferGranules) begin
              lmg_tb_log::fail($sformatf("tile %s port %0d VC %0d: credit %0d plus %0d granules held by the peer exceed %0d",
                                         tile_name(t), p, v, credit, int'(probe_held[1-t][p][v]), BufferGranules));
            end
          end
          if (rst_n[t] === 1'b1 && probe_reinit[t][p] === 1'b1) begin
            reinit_seen[t][p]++;
            if (t == keep_check_tile) mark_kept(t, p);
          end
        end
      end
    end
  end

  // Reorder RAM occupancy of every port
  logic [NumPorts-1:0][WindowFlits-1:0] probe_reorder_held[NumTiles];

  for (genvar p = 0; p < NumPorts; p++) begin : g_held_probe
    assign probe_reorder_held[TileA][p] = u_tile_a.g_port[p].u_port.u_rx_order.u_reorder.held_q;
    assign probe_reorder_held[TileB][p] = u_tile_b.g_port[p].u_port.u_rx_order.u_reorder.held_q;
  end

  // Release and read pointers of every reorder buffer. A flit between them has left the
  // buffer and waits for its in-order check.
  logic [NumPorts-1:0][SeqBits-1:0] probe_release[NumTiles];
  logic [NumPorts-1:0][SeqBits-1:0] probe_read[NumTiles];

  for (genvar p = 0; p < NumPorts; p++) begin : g_order_probe
    assign probe_release[TileA][p] = u_tile_a.g_port[p].u_port.u_rx_order.u_reorder.release_q;
    assign probe_release[TileB][p] = u_tile_b.g_port[p].u_port.u_rx_order.u_reorder.release_q;
    assign probe_read[TileA][p] = u_tile_a.g_port[p].u_port.u_rx_order.u_reorder.read_q;
    assign probe_read[TileB][p] = u_tile_b.g_port[p].u_port.u_rx_order.u_reorder.read_q;
  end

  // Flits that each port takes and numbers, for the lost-message reference
  logic [NumPorts-1:0] probe_take[NumTiles];
  logic [NumPorts-1:0][SeqBits-1:0] probe_take_seq[NumTiles];
  logic [NumPorts-1:0] probe_tag_fail[NumTiles];
  logic [NumPorts-1:0] probe_numbered[NumTiles];
  lmg_body_t [NumPorts-1:0] probe_numbered_body[NumTiles];

  for (genvar p = 0; p < NumPorts; p++) begin : g_lost_probe
    assign probe_take[TileA][p] = u_tile_a.g_port[p].u_port.u_rx_order.flit_received &&
                                  !u_tile_a.g_port[p].u_port.u_rx_order.duplicate &&
                                  !u_tile_a.g_port[p].u_port.u_rx_order.out_of_window;
    assign probe_take[TileB][p] = u_tile_b.g_port[p].u_port.u_rx_order.flit_received &&
                                  !u_tile_b.g_port[p].u_port.u_rx_order.duplicate &&
                                  !u_tile_b.g_port[p].u_port.u_rx_order.out_of_window;
    assign probe_take_seq[TileA][p] = flit_header(u_tile_a.g_port[p].u_port.u_rx_order.rx_flit.data).seq;
    assign probe_take_seq[TileB][p] = flit_header(u_tile_b.g_port[p].u_port.u_rx_order.rx_flit.data).seq;
    assign probe_tag_fail[TileA][p] = u_tile_a.g_port[p].u_port.u_rx_order.tag_fail;
    assign probe_tag_fail[TileB][p] = u_tile_b.g_port[p].u_port.u_rx_order.tag_fail;
    assign probe_numbered[TileA][p] = u_tile_a.g_port[p].u_port.u_tx_pack.flit.valid &&
                                      u_tile_a.g_port[p].u_port.u_tx_pack.flit_ready;
    assign probe_numbered[TileB][p] = u_tile_b.g_port[p].u_port.u_tx_pack.flit.valid &&
                                      u_tile_b.g_port[p].u_port.u_tx_pack.flit_ready;
    assign probe_numbered_body[TileA][p] = u_tile_a.g_port[p].u_port.u_tx_pack.flit.body;
    assign probe_numbered_body[TileB][p] = u_tile_b.g_port[p].u_port.u_tx_pack.flit.body;
  end

  always @(posedge clk) begin : lost_monitor
    if (tb_ready && lost.enable) begin
      lost.cyc = cycle;
      for (int t = 0; t < NumTiles; t++) begin
        if (rst_n[t] !== 1'b1) begin
          lost.core_reset(t);
          continue;
        end
        for (int p = 0; p < NumPorts; p++) begin
          if (probe_numbered[t][p] === 1'b1) lost.numbered(t, p, probe_numbered_body[t][p]);
          if (probe_tag_fail[t][p] === 1'b1) lost.not_sure(t, p, "a flit failed its tag check");
          if (probe_take[t][p] === 1'b1) begin
            int seq;
            seq = int'(probe_take_seq[t][p]);
            if (chan[1-t][p].plain_of.exists(seq)) lost.take(t, p, seq, chan[1-t][p].plain_of[seq]);
            else lost.not_sure(t, p, $sformatf("sequence %0d taken, but never seen on the channel", seq));
          end
          if (probe_reinit[t][p] === 1'b1) begin
            lost.reinit(t, p);
            chan[t][p].plain_of.delete();
          end
        end
      end
    end
  end

  // Compare every lost_message counter with the reference
  task automatic check_lost(string name);
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        logic [31:0] value;
        read_counter(t, p, CntLostMessage, value);
        lmg_tb_log::info($sformatf("%s: tile %s port %0d lost_message %0d, expected %0d (receive %0d, transmit %0d open and %0d dropped), last re-initialization held %0d flits and %0d starts",
                                   name, tile_name(t), p, value, lost.expected(t, p), lost.rx_lost[t][p],
                                   lost.tx_lost_open[t][p], lost.tx_dropped[t][p].size(), lost.held_flits[t][p],
                                   lost.held_starts[t][p]));
        if (lost.unsure[t][p] != "") begin
          lmg_tb_log::fail($sformatf("%s: tile %s port %0d: lost messages cannot be predicted, %s", name, tile_name(t),
                                     p, lost.unsure[t][p]));
        end else if (int'(value) != lost.expected(t, p)) begin
          lmg_tb_log::fail($sformatf("%s: tile %s port %0d lost_message %0d, expected %0d", name, tile_name(t), p,
                                     value, lost.expected(t, p)));
        end
      end
    end
  endtask

  // Complete messages that a receive buffer keeps at its re-initialization must arrive in full,
  // so the scoreboard holds them strictly again. They are the oldest of their stream, because
  // m_vc_ready has been low since before they arrived.
  function automatic void mark_kept(int t, int p);
    for (int v = 0; v < NumVcs; v++) begin
      int s;
      int sum;
      int n;
      s = sb.stream(t, p, v);
      sum = 0;
      n = 0;
      while (sum < int'(probe_complete[t][p][v]) && n < sb.expect_q[s].size()) begin
        granule_q_t want;
        want = sb.expect_q[s][n].expected();
        sum += want.size();
        sb.expect_q[s][n].strict = 1'b1;
        n++;
      end
      if (sum != int'(probe_complete[t][p][v])) begin
        lmg_tb_log::fail($sformatf("tile %s port %0d VC %0d: %0d complete granules kept at the re-initialization, not the end of a sent message (%0d granules in %0d messages)",
                                   tile_name(t), p, v, int'(probe_complete[t][p][v]), sum, n));
      end
      kept_messages[t][p][v] = n;
      kept_granules[t][p][v] = sum;
    end
  endfunction
  /* verilator lint_on BLKSEQ */

  // Helpers
  function automatic int port_reg(int p, int offset);
    return PortBase + PortStride * p + offset;
  endfunction

  function automatic int ctx_reg(int c, int offset);
    return RedBase + RegRedCtx + CtxStride * c + offset;
  endfunction

  function automatic string tile_name(int t);
    return t == TileA ? "A" : "B";
  endfunction

  function automatic bit sources_idle();
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (src[t][p].gen_remaining > 0 || src[t][p].queued() > 0 || src[t][p].cur != null) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit busy();
    if (!sources_idle()) return 1'b1;
    if (sb.outstanding() > 0) return 1'b1;
    if (sb.red_active && red.outstanding() > 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void report_outstanding();
    for (int s = 0; s < NumStreams; s++) begin
      if (sb.expect_q[s].size() > 0) begin
        $display("  outstanding to tile %s port %0d vc %0d: %0d messages, first %s",
                 tile_name(s / (NumPorts * NumVcs)), (s / NumVcs) % NumPorts, s % NumVcs,
                 sb.expect_q[s].size(), sb.expect_q[s][0].describe());
      end
    end
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (src[t][p].queued() > 0 || src[t][p].cur != null || src[t][p].gen_remaining > 0) begin
          $display("  source %s port %0d: %0d queued, %0d to generate, %0s, s_vc_ready %b",
                   tile_name(t), p, src[t][p].queued(), src[t][p].gen_remaining,
                   src[t][p].cur != null ? "mid-message" : "idle", s_vc_ready[t][p]);
        end
      end
    end
    if (sb.red_active) $display("  reduction results outstanding: %0d", red.outstanding());
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic reg_write(int t, int addr, logic [31:0] data);
    apb[t].write(16'(addr), data);
  endtask

  task automatic reg_read(int t, int addr, output logic [31:0] data);
    apb[t].read(16'(addr), data);
  endtask

  task automatic reg_expect(int t, int addr, logic [31:0] want, logic [31:0] mask = '1);
    logic [31:0] got;
    reg_read(t, addr, got);
    if ((got & mask) !== (want & mask)) begin
      lmg_tb_log::fail($sformatf("tile %s register 0x%04h: read %08h expected %08h (mask %08h)",
                                 tile_name(t), addr, got, want, mask));
    end
  endtask

  task automatic read_counter(int t, int p, lmg_counter_e c, output logic [31:0] value);
    reg_read(t, port_reg(p, RegCounter0 + 4 * int'(c)), value);
  endtask

  task automatic sum_counter(int t, lmg_counter_e c, output longint total);
    logic [31:0] value;
    total = 0;
    for (int p = 0; p < NumPorts; p++) begin
      read_counter(t, p, c, value);
      total += longint'(value);
    end
  endtask

  task automatic print_counters(int t, int p);
    logic [31:0] value;
    string line;
    line = $sformatf("counters %s port %0d:", tile_name(t), p);
    for (int i = 0; i < NumPortEvents; i++) begin
      read_counter(t, p, lmg_counter_e'(i), value);
      if (value != 0) line = {line, $sformatf(" %s=%0d", lmg_counter_e'(i), value)};
    end
    lmg_tb_log::info(line);
  endtask

  // Reset both domains of both tiles, with the channels configured while the links are down
  task automatic reset_all();
    sec_keys_loaded = 1'b0;
    sec_rekey_pending = 1'b0;
    rst_n <= '0;
    presetn <= '0;
    wait_cycles(20);
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        src[t][p].flush();
        snk[t][p].reset_state();
      end
    end
    @(posedge pclk);
    presetn <= '1;
    @(posedge clk);
    rst_n <= '1;
    repeat (16) @(posedge pclk);
  endtask

  // Hold the sinks of a tile quiet across its core reset, like a crossbar that drops its
  // unfinished message
  task automatic quiet_sinks(int t, bit quiet);
    for (int p = 0; p < NumPorts; p++) snk[t][p].quiet = quiet;
  endtask

  task automatic set_channels(int delay, int max_skew, bit reverse_some);
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        int skew[NumLanes];
        foreach (skew[l]) skew[l] = max_skew > 0 ? int'(test_rng.range(0, max_skew)) : 0;
        chan[t][p].configure(delay, skew, reverse_some && (p % 2 == 1));
        chan[t][p].clear_faults();
      end
    end
  endtask

  task automatic wait_links(logic [NumPorts-1:0] ports, int timeout);
    longint start;
    logic [31:0] status;
    bit up;
    start = cycle;
    forever begin
      string states;
      up = 1'b1;
      states = "";
      for (int t = 0; t < NumTiles; t++) begin
        for (int p = 0; p < NumPorts; p++) begin
          if (!ports[p]) continue;
          reg_read(t, port_reg(p, RegStatus), status);
          states = {states, $sformatf(" %s%0d=%0d", tile_name(t), p, status[2:0])};
          if (status[2:0] != 3'(LinkActive)) up = 1'b0;
        end
      end
      if (up) break;
      if (cycle - start > longint'(timeout)) lmg_tb_log::fail($sformatf("links not active after %0d cycles:%s", timeout, states));
      wait_cycles(200);
    end
    lmg_tb_log::info($sformatf("links active on ports %b after %0d cycles", ports, cycle - start));
    if (TbCfg.EnableSec) sec_load_keys(ports);
  endtask

  function automatic int sec_reg(int p, int offset);
    return SecBase + SecStride * p + offset;
  endfunction

  function automatic int slot_reg(int p, int index, int offset);
    return sec_reg(p, RegSecSlot + SecSlotStride * index + offset);
  endfunction

  // Stage a key and salt in slot index i of tile t port p and start its expansion
  task automatic sec_write_slot(int t, int p, int index, logic [255:0] key, logic [31:0] salt);
    for (int w = 0; w < 8; w++) begin
      reg_write(t, slot_reg(p, index, 4 * w), {key[32*w+:8], key[32*w+8+:8], key[32*w+16+:8], key[32*w+24+:8]});
    end
    reg_write(t, slot_reg(p, index, RegSecSalt), {salt[7:0], salt[15:8], salt[23:16], salt[31:24]});
    reg_write(t, slot_reg(p, index, RegSecLoad), 32'h1);
  endtask

  task automatic sec_wait_valid(int t, int p, int index);
    logic [31:0] value;
    longint start;
    start = cycle;
    forever begin
      reg_read(t, slot_reg(p, index, RegSecLoad), value);
      if (value[0] && !value[1]) break;
      if (cycle - start > 5000) begin
        lmg_tb_log::fail($sformatf("tile %s port %0d key slot %0d: LOAD reads %08h after %0d cycles",
                                   tile_name(t), p, index, value, cycle - start));
      end
    end
  endtask

  // Fresh keys for both directions of port p: receive slots first, then transmit slot 0
  task automatic sec_load_port(int p, bit new_life);
    logic [255:0] key[NumTiles];
    logic [31:0] salt[NumTiles];
    for (int t = 0; t < NumTiles; t++) begin
      for (int w = 0; w < 8; w++) key[t][32*w+:32] = test_rng.word();
      salt[t] = test_rng.word();
    end
    fork
      begin
        sec_write_slot(TileA, p, SecRxSlot0, key[TileB], salt[TileB]);
        sec_wait_valid(TileA, p, SecRxSlot0);
      end
      begin
        sec_write_slot(TileB, p, SecRxSlot0, key[TileA], salt[TileA]);
        sec_wait_valid(TileB, p, SecRxSlot0);
      end
    join
    for (int t = 0; t < NumTiles; t++) chan[t][p].load_key(1'b0, key[t], salt[t], new_life);
    fork
      begin
        reg_write(TileA, sec_reg(p, RegSecCtrl), 32'h0);
        sec_write_slot(TileA, p, SecTxSlot0, key[TileA], salt[TileA]);
        sec_wait_valid(TileA, p, SecTxSlot0);
      end
      begin
        reg_write(TileB, sec_reg(p, RegSecCtrl), 32'h0);
        sec_write_slot(TileB, p, SecTxSlot0, key[TileB], salt[TileB]);
        sec_wait_valid(TileB, p, SecTxSlot0);
      end
    join
    sec_loads++;
  endtask

  // Keys for every active port once the links are up; after a core reset, every slot of both
  // tiles must first read as cleared by the re-initialization
  task automatic sec_load_keys(logic [NumPorts-1:0] ports);
    logic [31:0] status;
    bit new_life;
    new_life = sec_rekey_pending || !sec_keys_loaded;
    if (sec_rekey_pending) begin
      for (int t = 0; t < NumTiles; t++) begin
        for (int p = 0; p < NumPorts; p++) begin
          longint start;
          if (!ports[p]) continue;
          start = cycle;
          forever begin
            reg_read(t, sec_reg(p, RegSecStatus), status);
            if (status[3:0] == 4'h0) break;
            if (cycle - start > 4000) begin
              lmg_tb_log::fail($sformatf("tile %s port %0d: key slots %b still valid after the re-initialization",
                                         tile_name(t), p, status[3:0]));
            end
            wait_cycles(100);
          end
        end
      end
    end else if (sec_keys_loaded) begin
      // A retrain keeps the keys
      for (int t = 0; t < NumTiles; t++) begin
        for (int p = 0; p < NumPorts; p++) begin
          if (!ports[p]) continue;
          reg_read(t, sec_reg(p, RegSecStatus), status);
          if (status[SecTxSlot0] !== 1'b1 || status[SecRxSlot0] !== 1'b1) begin
            lmg_tb_log::fail($sformatf("tile %s port %0d: key slots %b lost without a core reset",
                                       tile_name(t), p, status[3:0]));
          end
        end
      end
      return;
    end
    // Messages taken after the re-initialization must arrive whole once the keys are in
    if (sec_strict_on_link) begin
      sb.lossy = 1'b0;
      sec_strict_on_link = 1'b0;
    end
    if (sec_hold_cycles > 0) begin
      lmg_tb_log::info($sformatf("security: links up without keys, holding %0d cycles", sec_hold_cycles));
      wait_cycles(sec_hold_cycles);
    end
    for (int p = 0; p < NumPorts; p++) if (ports[p]) sec_load_port(p, new_life);
    sec_keys_loaded = 1'b1;
    sec_rekey_pending = 1'b0;
    lmg_tb_log::info($sformatf("security: keys loaded on ports %b of both tiles", ports));
  endtask

  // Core reset of tile t: the re-initialization that follows clears the keys of both tiles
  task automatic note_core_reset(int t);
    if (!TbCfg.EnableSec) return;
    sec_rekey_pending = 1'b1;
    for (int u = 0; u < NumTiles; u++) for (int p = 0; p < NumPorts; p++) chan[u][p].note_core_reset();
    lmg_tb_log::info($sformatf("security: core reset of tile %s, keys to be reloaded", tile_name(t)));
  endtask

  // Reset, set port modes and wait for every link
  task automatic bring_up(bit red_topology, logic [NumPorts-1:0] ports = '1, int timeout = 40000);
    logic [31:0] build;
    reset_all();
    reg_expect(TileA, RegId, IdValue);
    reg_expect(TileB, RegId, IdValue);
    if (red_topology) begin
      reg_read(TileB, RegBuild, build);
      if (!build[0]) lmg_tb_log::fail("reduction engine not in this build (BUILD bit 0 is 0)");
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (!ports[p]) begin
        reg_write(TileA, port_reg(p, RegPortCtrl), '0);
        reg_write(TileB, port_reg(p, RegPortCtrl), '0);
      end else if (red_topology) begin
        reg_write(TileB, port_reg(p, RegPortCtrl), CtrlEngine);
        reg_write(TileB, port_reg(p, RegPortCtrl), CtrlEngine | CtrlEnable);
      end
    end
    if (TbCfg.EnableSec) begin
      reg_read(TileA, RegBuild, build);
      if (!build[1]) lmg_tb_log::fail("security build expected (BUILD bit 1 is 0)");
    end
    wait_links(ports, timeout);
    if (red_topology) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (ports[p]) reg_expect(TileA, port_reg(p, RegStatus), 32'h20, 32'h20);
      end
    end
  endtask

  task automatic configure_traffic(int t, int p, int messages, logic [NumVcs-1:0] vcs, int len_min,
                                   int len_max);
    src[t][p].gen_vc_mask = vcs;
    src[t][p].gen_len_min = len_min;
    src[t][p].gen_len_max = len_max;
    src[t][p].gen_remaining = messages;
  endtask

  task automatic traffic_all(int messages, logic [NumVcs-1:0] vcs, int len_min = 1, int len_max = 32);
    for (int t = 0; t < NumTiles; t++) for (int p = 0; p < NumPorts; p++) configure_traffic(t, p, messages, vcs, len_min, len_max);
  endtask

  task automatic wait_drain(int timeout);
    longint start;
    start = cycle;
    while (busy()) begin
      if (cycle - start > longint'(timeout)) begin
        report_outstanding();
        lmg_tb_log::fail($sformatf("traffic did not drain within %0d cycles", timeout));
      end
      wait_cycles(64);
    end
    lmg_tb_log::info($sformatf("drained: %0d messages delivered, %0d lost, %0d truncated, %0d results",
                               sb.delivered, sb.lost, sb.truncated, red.results_checked));
  endtask

  function automatic longint sealed_total();
    longint n;
    n = 0;
    for (int t = 0; t < NumTiles; t++) for (int p = 0; p < NumPorts; p++) n += chan[t][p].sealed_flits;
    return n;
  endfunction

  function automatic longint wire_total();
    longint n;
    n = 0;
    for (int t = 0; t < NumTiles; t++) for (int p = 0; p < NumPorts; p++) n += chan[t][p].wire_messages;
    return n;
  endfunction

  task automatic finish_test();
    sb.final_check();
    sec_check_tracker();
    if (TbCfg.EnableSec) begin
      lmg_tb_log::info($sformatf("security: %0d data flits opened and tag-checked, %0d messages decrypted and matched, %0d (key, IV) pairs, %0d identical resends, %0d key loads",
                                 sealed_total(), wire_total(), iv.pairs, iv.resends, sec_loads));
      if (sealed_total() == 0 && sb.delivered > 0) lmg_tb_log::fail("security: messages delivered but no sealed flit was checked");
    end
    test_done = 1'b1;
    $display("PASS %s", test_name);
    $finish;
  endtask

  task automatic all_faults(int unsigned flit_error_ppm, int unsigned flit_flip_ppm = 0);
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        chan[t][p].flit_error_ppm = flit_error_ppm;
        chan[t][p].flit_flip_ppm = flit_flip_ppm;
      end
    end
  endtask

  task automatic clear_all_faults();
    for (int t = 0; t < NumTiles; t++) for (int p = 0; p < NumPorts; p++) chan[t][p].clear_faults();
  endtask

  // Reduction set-up: contexts with distinct rank ports and disjoint slot ranges
  task automatic red_contexts(int count, int ranks_min, int ranks_max, int slots, int chunks,
                              int fixed_fmt, int fixed_op, logic [NumPorts-1:0] ports,
                              ref lmg_red_ctx_cfg list[$]);
    int next_base[NumPorts];
    foreach (next_base[p]) next_base[p] = 0;
    for (int c = 0; c < count; c++) begin
      lmg_red_ctx_cfg cfg;
      int avail[$];
      cfg = new();
      cfg.id = c;
      cfg.fmt = lmg_fmt_e'(fixed_fmt >= 0 ? fixed_fmt : test_rng.range(0, 2));
      cfg.op = lmg_op_e'(fixed_op >= 0 ? fixed_op : test_rng.range(0, 2));
      for (int p = 0; p < NumPorts; p++) if (ports[p]) avail.push_back(p);
      cfg.ranks = test_rng.range(ranks_min, ranks_max > avail.size() ? avail.size() : ranks_max);
      for (int r = 0; r < cfg.ranks; r++) begin
        int pick;
        pick = test_rng.range(0, avail.size() - 1);
        cfg.rank_port[r] = avail[pick];
        avail.delete(pick);
      end
      for (int r = cfg.ranks; r < MaxRanks; r++) cfg.rank_port[r] = 0;
      for (int p = 0; p < NumPorts; p++) begin
        cfg.slot_count[p] = cfg.rank_on_port(p) >= 0 ? slots : 0;
        cfg.slot_base[p] = next_base[p];
        next_base[p] += cfg.slot_count[p];
        if (next_base[p] > StagingSlotsMax) lmg_tb_log::fail("test set-up: staging slots over-subscribed");
      end
      cfg.chunks = chunks;
      list.push_back(cfg);
    end
  endtask

  task automatic red_program(lmg_red_ctx_cfg list[$], logic [NumPorts-1:0] mask, longint rank0_delay = 0);
    reg_write(TileB, RedBase + RegRedPortMask, 32'(mask));
    red.port_mask = mask;
    foreach (list[i]) begin
      lmg_red_ctx_cfg cfg;
      cfg = list[i];
      reg_write(TileB, ctx_reg(cfg.id, 'h00), cfg.cfg_word(1'b0));
      for (int p = 0; p < NumPorts; p++) begin
        reg_write(TileB, ctx_reg(cfg.id, 'h04 + 4 * p), {7'd0, 9'(cfg.slot_count[p]), 8'd0, 8'(cfg.slot_base[p])});
      end
      reg_write(TileB, ctx_reg(cfg.id, 'h00), cfg.cfg_word(1'b1));
      if (!red.ctx.exists(cfg.id)) red.add_context(cfg, test_rng);
    end
    reg_write(TileB, RedBase + RegRedCtrl, 32'h1);
    sb.red_active = 1'b1;
    foreach (list[i]) begin
      for (int r = 0; r < list[i].ranks; r++) begin
        int p;
        p = list[i].rank_port[r];
        accel[p].add(list[i].id, r, list[i].slot_count[p], r == 0 ? cycle + rank0_delay : 0);
      end
    end
    for (int p = 0; p < NumPorts; p++) accel[p].enable = 1'b1;
    lmg_tb_log::info($sformatf("reduction: %0d contexts programmed, port mask %b", list.size(), mask));
  endtask

  task automatic red_bring_up(logic [NumPorts-1:0] ports = '1);
    bring_up(1'b1, ports);
    for (int p = 0; p < NumPorts; p++) begin
      accel[p].clear();
      src[TileA][p].accel = accel[p];
      sb.accel[p] = accel[p];
    end
  endtask

  task automatic red_check_counters(longint want_results, int want_discards = 0);
    logic [31:0] value;
    reg_read(TileB, RedBase + RegRedResults, value);
    if (value != 32'(want_results)) lmg_tb_log::fail($sformatf("RESULTS counter %0d, expected %0d", value, want_results));
    reg_expect(TileB, RedBase + RegRedPoisoned, 0);
    reg_expect(TileB, RedBase + RegRedDiscards, 32'(want_discards));
    reg_expect(TileB, RedBase + RegRedChecksums, 0);
  endtask

  function automatic longint total_chunks(lmg_red_ctx_cfg list[$]);
    longint n;
    n = 0;
    foreach (list[i]) n += longint'(list[i].chunks);
    return n;
  endfunction

  //--------------------------------------------------------------------------------------------
  // Tests
  //--------------------------------------------------------------------------------------------

  task automatic test_ref_selfcheck();
    string path;
    int fd;
    string line;
    int reductions;
    int crcs;
    int gcms;
    int flits;
    if (!$value$plusargs("vectors=%s", path)) lmg_tb_log::fail("ref_selfcheck: +vectors=FILE missing");
    fd = $fopen(path, "r");
    if (fd == 0) lmg_tb_log::fail($sformatf("ref_selfcheck: cannot open %s", path));
    reductions = 0;
    crcs = 0;
    gcms = 0;
    flits = 0;
    while ($fgets(line, fd) > 0) begin
      if (line.len() < 2) continue;
      if (line.getc(0) == "R") begin
        int fmt;
        int op;
        int ranks;
        logic [31:0] w[5];
        block_t operand[MaxRanks];
        block_t got;
        if ($sscanf(line, "R %d %d %d %h %h %h %h %h", fmt, op, ranks, w[0], w[1], w[2], w[3], w[4]) != 8) begin
          lmg_tb_log::fail($sformatf("ref_selfcheck: bad line %s", line));
        end
        for (int r = 0; r < MaxRanks; r++) begin
          operand[r] = '0;
          operand[r][31:0] = w[r];
        end
        got = red.fold(lmg_fmt_e'(fmt), lmg_op_e'(op), ranks, operand);
        if (got[31:0] !== w[4]) begin
          lmg_tb_log::fail($sformatf("ref_selfcheck: fmt %0d op %0d ranks %0d %08h %08h %08h %08h: model %08h vector %08h",
                                     fmt, op, ranks, w[0], w[1], w[2], w[3], got[31:0], w[4]));
        end
        reductions++;
      end else if (line.getc(0) == "C") begin
        logic [FlitBits-1:0] flit;
        int good;
        if ($sscanf(line, "C %h %d", flit, good) != 2) lmg_tb_log::fail($sformatf("ref_selfcheck: bad line %s", line));
        if ((lmg_ref_flit_ok(flit) != 0) != (good != 0)) begin
          lmg_tb_log::fail($sformatf("ref_selfcheck: CRC vector %0d judged %0d, expected %0d", crcs, lmg_ref_flit_ok(flit), good));
        end
        crcs++;
      end else if (line.getc(0) == "G") begin
        bit [255:0] key;
        bit [95:0] nonce;
        bit [511:0] aad;
        bit [FlitBits-1:0] pt;
        bit [FlitBits-1:0] ct_want;
        bit [FlitBits-1:0] ct;
        bit [127:0] tag_want;
        bit [127:0] tag;
        bit [FlitBits-1:0] mask;
        int aad_len;
        int pt_len;
        if ($sscanf(line, "G %h %h %d %h %d %h %h %h", key, nonce, aad_len, aad, pt_len, pt, ct_want, tag_want) != 8) begin
          lmg_tb_log::fail($sformatf("ref_selfcheck: bad line %s", line));
        end
        lmg_ref_gcm_seal(key, nonce, aad, aad_len, pt, pt_len, ct, tag);
        mask = '0;
        for (int i = 0; i < 8 * pt_len; i++) mask[i] = 1'b1;
        if ((ct & mask) !== ct_want || tag !== tag_want) begin
          lmg_tb_log::fail($sformatf("ref_selfcheck: GCM vector %0d (AAD %0d bytes, data %0d bytes): tag %032h expected %032h",
                                     gcms, aad_len, pt_len, tag, tag_want));
        end
        gcms++;
      end else if (line.getc(0) == "F") begin
        bit [255:0] key;
        bit [31:0] salt;
        longint unsigned ext_seq;
        int key_slot;
        bit [FlitBits-1:0] flit;
        bit [FlitBits-1:0] want;
        bit [FlitBits-1:0] plain;
        int good;
        int ok;
        if ($sscanf(line, "F %h %h %h %d %h %h %d", key, salt, ext_seq, key_slot, flit, want, good) != 7) begin
          lmg_tb_log::fail($sformatf("ref_selfcheck: bad line %s", line));
        end
        ok = lmg_ref_flit_open(key, salt, ext_seq, key_slot, flit, plain);
        if ((ok != 0) != (good != 0)) lmg_tb_log::fail($sformatf("ref_selfcheck: sealed flit %0d judged %0d, expected %0d", flits, ok, good));
        if (good != 0 && plain !== want) lmg_tb_log::fail($sformatf("ref_selfcheck: sealed flit %0d decrypts to other plaintext", flits));
        flits++;
      end else begin
        lmg_tb_log::fail($sformatf("ref_selfcheck: unparsed line %s", line));
      end
    end
    $fclose(fd);
    if (reductions < 1000 || crcs < 16 || gcms < 256 || flits < 32) begin
      lmg_tb_log::fail($sformatf("ref_selfcheck: only %0d reduction, %0d CRC, %0d GCM and %0d sealed-flit vectors",
                                 reductions, crcs, gcms, flits));
    end
    lmg_tb_log::info($sformatf("ref_selfcheck: %0d reduction, %0d CRC, %0d GCM and %0d sealed-flit vectors match",
                               reductions, crcs, gcms, flits));
    test_done = 1'b1;
    $display("PASS %s", test_name);
    $finish;
  endtask

  task automatic test_smoke();
    set_channels(16, 0, 1'b0);
    bring_up(1'b0);
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int v = 0; v < NumVcs; v++) src[t][p].queue_message(src[t][p].data_message(lmg_vc_e'(v), int'(test_rng.range(1, 32))));
      end
    end
    wait_drain(20000);
    finish_test();
  endtask

  task automatic test_random_traffic();
    set_channels(16, 0, 1'b0);
    bring_up(1'b0);
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        src[t][p].valid_pct = 80;
        snk[t][p].ready_pct = 70;
        snk[t][p].vc_toggle_ppm = 20000;
      end
    end
    traffic_all(150, '1);
    wait_drain(200000);

    // Lengths 1, 8, 9 and 32 on every VC, over all sources
    for (int v = 0; v < NumVcs; v++) begin
      logic [3:0] seen;
      seen = '0;
      for (int t = 0; t < NumTiles; t++) for (int p = 0; p < NumPorts; p++) seen |= src[t][p].lengths_seen[v];
      if (seen != 4'hF) lmg_tb_log::fail($sformatf("random_traffic: cover lengths 1/8/9/32 on VC %0d hit %b", v, seen));
    end
    finish_test();
  endtask

  task automatic test_vc_stall();
    set_channels(16, 0, 1'b0);
    bring_up(1'b0);
    for (int stalled = 0; stalled < NumVcs; stalled++) begin
      longint start;
      lmg_tb_log::info($sformatf("vc_stall: holding m_vc_ready[%0d] low at tile B", stalled));
      for (int p = 0; p < NumPorts; p++) begin
        snk[TileB][p].vc_force_low = 4'(1 << stalled);
        // Enough on the stalled VC to use up its credit, plus traffic on the others
        configure_traffic(TileA, p, 180, '1, 24, 32);
      end
      start = cycle;
      forever begin
        int others;
        others = 0;
        for (int p = 0; p < NumPorts; p++) begin
          for (int v = 0; v < NumVcs; v++) if (v != stalled) others += sb.expect_q[sb.stream(TileB, p, v)].size();
          for (int v = 0; v < NumVcs; v++) if (v != stalled) others += src[TileA][p].vcq[v].size();
          others += src[TileA][p].gen_remaining > 0 && src[TileA][p].vcq[stalled].size() == 0 ? 1 : 0;
        end
        if (others == 0) break;
        if (cycle - start > 100000) begin
          report_outstanding();
          lmg_tb_log::fail($sformatf("vc_stall: other VCs blocked while VC %0d is stalled", stalled));
        end
        wait_cycles(64);
      end
      lmg_tb_log::info($sformatf("vc_stall: other VCs drained with VC %0d stalled after %0d cycles", stalled, cycle - start));
      for (int p = 0; p < NumPorts; p++) snk[TileB][p].vc_force_low = '0;
      wait_drain(100000);
      begin
        longint waits;
        waits = 0;
        for (int p = 0; p < NumPorts; p++) waits += src[TileA][p].vc_wait_cycles[stalled];
        lmg_tb_log::info($sformatf("vc_stall: sources waited %0d cycles on s_vc_ready[%0d] low", waits, stalled));
        if (waits == 0) lmg_tb_log::fail($sformatf("vc_stall: stalled VC %0d never ran out of credit", stalled));
        for (int p = 0; p < NumPorts; p++) src[TileA][p].vc_wait_cycles[stalled] = 0;
      end
    end
    finish_test();
  endtask

  task automatic test_skew_bubbles();
    logic [31:0] status;
    set_channels(16, 8, 1'b1);
    for (int t = 0; t < NumTiles; t++) for (int p = 0; p < NumPorts; p++) chan[t][p].bubble_ppm = 5000;
    bring_up(1'b0);
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        reg_read(t, port_reg(p, RegStatus), status);
        lmg_tb_log::info($sformatf("tile %s port %0d: reversed %0d skew %h, applied reverse %0d skew %0d %0d %0d %0d",
                                   tile_name(t), p, status[3], status[31:16], chan[1-t][p].reverse,
                                   chan[1-t][p].skew[0], chan[1-t][p].skew[1], chan[1-t][p].skew[2], chan[1-t][p].skew[3]));
        if (status[3] != chan[1-t][p].reverse) lmg_tb_log::fail($sformatf("tile %s port %0d: STATUS lanes reversed %0d, applied %0d", tile_name(t), p, status[3], chan[1-t][p].reverse));
      end
    end
    traffic_all(60, '1);
    wait_drain(100000);
    lmg_tb_log::info($sformatf("skew_bubbles: %0d bubbles inserted on A->B port 0", chan[TileA][0].bubbles));
    finish_test();
  endtask

  task automatic test_latency();
    int tx_max;
    int rx_max;
    int tx_min;
    int rx_min;
    set_channels(16, 0, 1'b0);
    bring_up(1'b0);
    probe.enable = 1'b1;
    for (int p = 0; p < NumPorts; p++) begin
      src[TileA][p].gap_cycles = 150;
      src[TileA][p].gen_depth = 1;
      configure_traffic(TileA, p, 24, '1, 1, 32);
    end
    wait_drain(100000);
    if (probe.tx_samples.size() == 0 || probe.rx_samples.size() == 0) begin
      lmg_tb_log::fail($sformatf("latency: %0d transmit and %0d receive samples", probe.tx_samples.size(), probe.rx_samples.size()));
    end
    tx_max = 0;
    rx_max = 0;
    tx_min = 1 << 30;
    rx_min = 1 << 30;
    foreach (probe.tx_samples[i]) begin
      if (probe.tx_samples[i] > tx_max) tx_max = probe.tx_samples[i];
      if (probe.tx_samples[i] < tx_min) tx_min = probe.tx_samples[i];
    end
    foreach (probe.rx_samples[i]) begin
      if (probe.rx_samples[i] > rx_max) rx_max = probe.rx_samples[i];
      if (probe.rx_samples[i] < rx_min) rx_min = probe.rx_samples[i];
    end
    lmg_tb_log::info($sformatf("latency: transmit %0d..%0d cycles over %0d messages (target at most 14)", tx_min, tx_max, probe.tx_samples.size()));
    lmg_tb_log::info($sformatf("latency: receive %0d..%0d cycles over %0d messages (target at most 22)", rx_min, rx_max, probe.rx_samples.size()));
    if (tx_max > 14) lmg_tb_log::fail($sformatf("latency: transmit %0d cycles above 14", tx_max));
    if (rx_max > 22) lmg_tb_log::fail($sformatf("latency: receive %0d cycles above 22", rx_max));
    finish_test();
  endtask

  task automatic test_axis_rules();
    int partial;
    int overlong;
    int cuts;
    int orphans;
    logic [31:0] value;
    set_channels(16, 0, 1'b0);
    bring_up(1'b0);
    reg_write(TileA, port_reg(0, RegIrqEnable), 32'h1C);

    // Tie every cut mark on the wire to its message and time the delivery against it
    sb.track_wire = 1'b1;
    sb.cut_check = 1'b1;
    sb.cut_idle_limit = 22;
    foreach (chan[t, p]) chan[t][p].cut_watch = 1'b1;
    partial = 0;
    overlong = 0;
    cuts = 0;
    orphans = 0;
    for (int i = 0; i < 40; i++) begin
      lmg_msg m;
      m = src[TileA][0].data_message(lmg_vc_e'(i % NumVcs), int'(test_rng.range(1, 32)));
      case (i % 5)
        1: begin
          m.last_keep_bytes = test_rng.range(1, 15);
          partial++;
        end
        2: begin
          m = src[TileA][0].data_message(lmg_vc_e'(i % NumVcs), int'(test_rng.range(33, 40)));
          overlong++;
        end
        3: begin
          m = src[TileA][0].data_message(lmg_vc_e'(i % NumVcs), int'(test_rng.range(9, 32)));
          m.cut_beats = test_rng.range(1, m.full_beats() - 1);
          cuts++;
        end
        default: ;
      endcase
      src[TileA][0].queue_message(m);
      src[TileA][0].gen_remaining = 0;

      // Queue the message after half of the cuts at once, so that the cut reaches a backlogged
      // packer and its mark shares the flit of the last granule, and after the other half once
      // the packer has drained, so that the mark goes in the next flit
      if (i % 5 != 3) wait_cycles(4);
      else if (i % 10 == 8) wait_cycles(80);
    end
    wait_drain(50000);

    // A beat without start while no message is open
    begin
      lmg_msg m;
      m = src[TileA][1].data_message(VcRequest, 8);
      m.orphan = 1'b1;
      m.kind = MsgDiscard;
      src[TileA][1].queue_message(m);
      orphans++;
    end
    src[TileA][1].queue_message(src[TileA][1].data_message(VcRequest, 3));
    wait_drain(20000);

    read_counter(TileA, 0, CntTkeepError, value);
    if (value != 32'(partial)) lmg_tb_log::fail($sformatf("tkeep_error %0d, expected %0d", value, partial));
    read_counter(TileA, 0, CntOverlength, value);
    if (value != 32'(overlong)) lmg_tb_log::fail($sformatf("overlength %0d, expected %0d", value, overlong));
    if (value != 32'(src[TileA][0].overlength_predicted)) begin
      lmg_tb_log::fail($sformatf("overlength %0d, model %0d", value, src[TileA][0].overlength_predicted));
    end
    read_counter(TileA, 0, CntFramingError, value);
    if (value != 32'(cuts)) lmg_tb_log::fail($sformatf("framing_error port 0 %0d, expected %0d cuts", value, cuts));
    if (value != 32'(src[TileA][0].framing_predicted)) begin
      lmg_tb_log::fail($sformatf("framing_error port 0 %0d, model %0d", value, src[TileA][0].framing_predicted));
    end
    read_counter(TileA, 1, CntFramingError, value);
    if (value != 32'(orphans)) lmg_tb_log::fail($sformatf("framing_error port 1 %0d, expected %0d", value, orphans));
    reg_read(TileA, port_reg(0, RegIrqStatus), value);
    if ((value & 32'h1C) != 32'h1C) lmg_tb_log::fail($sformatf("IRQ_STATUS %08h lacks bits 4:2", value));
    reg_expect(TileA, RegIrqSummary, 32'h1, 32'h1);
    if (irq[TileA] !== 1'b1) lmg_tb_log::fail("irq low with an enabled status bit set");
    reg_write(TileA, port_reg(0, RegIrqStatus), 32'h1C);
    reg_expect(TileA, port_reg(0, RegIrqStatus), 0, 32'h1C);
    wait_cycles(20);
    if (irq[TileA] !== 1'b0) lmg_tb_log::fail("irq still high after W1C");
    lmg_tb_log::info($sformatf("axis_rules: %0d rounded, %0d overlength, %0d cut, %0d orphan beats counted", partial, overlong, cuts, orphans));
    lmg_tb_log::info($sformatf("axis_rules: %0d cut messages delivered with the error bit, marks %0d in the flit of the last granule and %0d in the next, at most %0d idle m_axis cycles after the mark arrived (limit %0d)",
                               sb.cut_checked, chan[TileA][0].marks[0], chan[TileA][0].marks[1], sb.cut_idle_max,
                               sb.cut_idle_limit));
    // An over-long message is cut at its 32nd granule like one cut by a start beat
    if (cuts == 0 || overlong == 0) lmg_tb_log::fail("axis_rules: no message was cut");
    if (sb.cut_checked != longint'(cuts + overlong)) begin
      lmg_tb_log::fail($sformatf("axis_rules: %0d cut messages timed against their mark, %0d cut and %0d over-long",
                                 sb.cut_checked, cuts, overlong));
    end
    if (chan[TileA][0].marks[0] + chan[TileA][0].marks[1] != longint'(cuts + overlong)) begin
      lmg_tb_log::fail($sformatf("axis_rules: %0d cut marks on the wire, %0d cuts and %0d over-long",
                                 chan[TileA][0].marks[0] + chan[TileA][0].marks[1], cuts, overlong));
    end
    if (chan[TileA][0].marks[0] == 0 || chan[TileA][0].marks[1] == 0) begin
      lmg_tb_log::fail("axis_rules: cut marks were not sent in both places");
    end
    if (chan[TileA][0].unmarked_cuts != 0) begin
      lmg_tb_log::fail($sformatf("axis_rules: %0d cut messages followed on their VC without a mark", chan[TileA][0].unmarked_cuts));
    end
    finish_test();
  endtask

  task automatic test_regs();
    logic [31:0] value;
    logic [31:0] count_before;
    set_channels(16, 0, 1'b0);
    reset_all();
    for (int t = 0; t < NumTiles; t++) begin
      reg_expect(t, RegId, IdValue);
      reg_expect(t, RegBuild, {30'd0, TbCfg.EnableSec, TbCfg.EnableReduction});
      reg_expect(t, RegScratch, 0);
      reg_write(t, RegScratch, 32'hA5A5_5A5A);
      reg_expect(t, RegScratch, 32'hA5A5_5A5A);
      reg_write(t, RegScratch, 32'h0123_4567);
      reg_expect(t, RegScratch, 32'h0123_4567);
      for (int p = 0; p < NumPorts; p++) begin
        reg_expect(t, port_reg(p, RegPortCtrl), 32'h1, 32'hF);
        reg_expect(t, port_reg(p, RegVcWeight), 32'h1111, 32'hFFFF);
        reg_expect(t, port_reg(p, RegReplay), 32'h0008_0100, 32'h00FF_FFFF);
        reg_expect(t, port_reg(p, RegHeartbeat), 32'd4096, 32'h000F_FFFF);
        reg_expect(t, port_reg(p, RegErrorWindow), 32'h0040_000C, 32'hFFFF_001F);
        reg_expect(t, port_reg(p, RegLockLoss), 32'd16, 32'hFF);
        reg_expect(t, port_reg(p, RegTraining), 32'd65536);
        reg_expect(t, port_reg(p, RegIrqEnable), 0);
        for (int i = 0; i < NumPortEvents; i++) begin
          if (lmg_counter_e'(i) inside {CntFlitSent, CntFlitReceived}) continue;
          reg_expect(t, port_reg(p, RegCounter0 + 4 * i), 0);
        end
        reg_write(t, port_reg(p, RegVcWeight), 32'h4321);
        reg_expect(t, port_reg(p, RegVcWeight), 32'h4321, 32'hFFFF);
        reg_write(t, port_reg(p, RegVcWeight), 32'h1111);
        reg_write(t, port_reg(p, RegTraining), 32'hFFF0_1234);
        reg_expect(t, port_reg(p, RegTraining), 32'h0000_1234);
        reg_write(t, port_reg(p, RegTraining), 32'd65536);
      end
      if (TbCfg.EnableReduction) begin
        reg_expect(t, RedBase + RegRedPortMask, 32'hF, 32'hF);
        reg_write(t, ctx_reg(5, 'h00), 32'h0000_E462);
        reg_expect(t, ctx_reg(5, 'h00), 32'h0000_E462, 32'h0000_FFFF);
        reg_write(t, ctx_reg(5, 'h08), 32'h0010_0020);
        reg_expect(t, ctx_reg(5, 'h08), 32'h0010_0020, 32'h01FF_00FF);
        reg_write(t, ctx_reg(5, 'h08), 0);
        reg_write(t, ctx_reg(5, 'h00), 0);
      end else begin
        apb[t].expect_error(1'b0, 16'(RedBase));
      end
      if (!TbCfg.EnableSec) apb[t].expect_error(1'b0, 16'(SecBase));
      apb[t].expect_error(1'b0, 16'h0010);
      apb[t].expect_error(1'b1, 16'h0FFC);
      apb[t].expect_error(1'b0, 16'(port_reg(0, 'h100)));
    end

    // Counters count and clear
    wait_links('1, 40000);
    if (TbCfg.EnableSec) begin
      for (int t = 0; t < NumTiles; t++) begin
        reg_expect(t, sec_reg(1, RegSecStatus), 32'h5, 32'hF);
        reg_expect(t, slot_reg(1, SecTxSlot0, RegSecLoad), 32'h1, 32'h3);
        reg_expect(t, slot_reg(1, SecTxSlot0, 0), 32'h0);
        reg_write(t, slot_reg(1, 1, RegSecSalt), 32'hC0DE_5A17);
        reg_expect(t, slot_reg(1, 1, RegSecSalt), 32'hC0DE_5A17);
        reg_expect(t, sec_reg(1, RegSecCtrl), 32'h0, 32'h1);
        reg_expect(t, sec_reg(1, RegSecTagErrors), 32'h0);
        apb[t].expect_error(1'b0, 16'(sec_reg(1, 'h018)));
        apb[t].expect_error(1'b1, 16'(sec_reg(1, 'h200)));
      end
    end
    traffic_all(4, '1);
    wait_drain(20000);
    read_counter(TileA, 0, CntFlitSent, count_before);
    if (count_before == 0) lmg_tb_log::fail("flit_sent counter did not count");
    src[TileA][2].queue_message(src[TileA][2].data_message(VcRequest, 5));
    src[TileA][2].vcq[0][0].last_keep_bytes = 3;
    wait_drain(20000);
    read_counter(TileA, 2, CntTkeepError, value);
    if (value != 1) lmg_tb_log::fail($sformatf("tkeep_error %0d, expected 1", value));
    reg_write(TileA, port_reg(2, RegCounterClear), 32'h1);
    read_counter(TileA, 2, CntTkeepError, value);
    if (value != 0) lmg_tb_log::fail($sformatf("tkeep_error %0d after COUNTER_CLEAR", value));
    reg_write(TileA, port_reg(0, RegCounterClear), 32'h1);
    read_counter(TileA, 0, CntFlitSent, value);
    if (value >= count_before) lmg_tb_log::fail($sformatf("flit_sent %0d after COUNTER_CLEAR, %0d before", value, count_before));
    finish_test();
  endtask

  task automatic test_fec_bitflip();
    longint corrected;
    longint crc;
    longint uncorrectable;
    longint replays;
    set_channels(16, 0, 1'b0);
    bring_up(1'b0);
    all_faults(0, 100000);
    traffic_all(60, '1);
    wait_drain(100000);
    sum_counter(TileB, CntFecCorrected, corrected);
    sum_counter(TileB, CntCrcError, crc);
    sum_counter(TileB, CntFecUncorrectable, uncorrectable);
    sum_counter(TileA, CntReplay, replays);
    lmg_tb_log::info($sformatf("fec_bitflip: %0d flits flipped A->B port 0, B corrected %0d, crc %0d, uncorrectable %0d, A replays %0d",
                               chan[TileA][0].flipped, corrected, crc, uncorrectable, replays));
    if (corrected == 0) lmg_tb_log::fail("fec_bitflip: no corrected flits counted");
    if (crc != 0 || uncorrectable != 0 || replays != 0) lmg_tb_log::fail("fec_bitflip: single-bit errors were not all corrected");
    finish_test();
  endtask

  task automatic test_replay_random();
    longint replays;
    set_channels(16, 0, 1'b0);
    bring_up(1'b0);
    all_faults(10000);
    for (int t = 0; t < NumTiles; t++) for (int p = 0; p < NumPorts; p++) chan[t][p].burst_ppm = 200;
    traffic_all(100, '1);
    wait_drain(200000);
    sum_counter(TileA, CntReplay, replays);
    lmg_tb_log::info($sformatf("replay_random: %0d flits destroyed A->B port 0, A replays %0d", chan[TileA][0].destroyed, replays));
    if (replays == 0) lmg_tb_log::fail("replay_random: no replays counted");
    finish_test();
  endtask

  // Lose the flit that carries a NAK, so that only the replay timer recovers
  task automatic test_acknak_loss();
    longint expiries;
    bit hit;
    set_channels(16, 0, 1'b0);
    bring_up(1'b0);
    chan[TileA][0].log_enable = 1'b1;
    chan[TileB][0].log_enable = 1'b1;
    configure_traffic(TileA, 0, 100000, 4'b0001, 32, 32);
    hit = 1'b0;
    for (int attempt = 0; attempt < 8 && !hit; attempt++) begin
      int count_before;
      wait_cycles(600);
      count_before = chan[TileB][0].log.size();
      chan[TileA][0].destroy_left = 1;
      wait_cycles(chan[TileA][0].delay + 4 + 2 * attempt);
      chan[TileB][0].destroy_left = 12;
      wait_cycles(400);
      for (int i = count_before; i < chan[TileB][0].log.size(); i++) begin
        if (chan[TileB][0].log[i].destroyed && chan[TileB][0].log[i].header.ack_type == AckNak) hit = 1'b1;
      end
    end
    if (!hit) lmg_tb_log::fail("acknak_loss: no NAK-carrying flit was destroyed");
    for (int t = 0; t < NumTiles; t++) for (int p = 0; p < NumPorts; p++) chan[t][p].flit_error_ppm = p == 0 ? 20000 : 5000;
    wait_cycles(5000);
    src[TileA][0].gen_remaining = 0;
    traffic_all(30, '1);
    wait_drain(200000);
    sum_counter(TileA, CntTimerExpiry, expiries);
    lmg_tb_log::info($sformatf("acknak_loss: NAK flit lost, A timer expiries %0d", expiries));
    if (expiries == 0) lmg_tb_log::fail("acknak_loss: replay timer never expired");
    finish_test();
  endtask

  task automatic run_burst(int flits);
    int naked[int];
    int dup;
    logic [31:0] gbn;
    logic [31:0] naks;
    set_channels(16, 0, 1'b0);
    bring_up(1'b0);
    for (int t = 0; t < NumTiles; t++) for (int p = 0; p < NumPorts; p++) reg_write(t, port_reg(p, RegLockLoss), 32'd100);
    chan[TileB][0].log_enable = 1'b1;
    configure_traffic(TileA, 0, 100000, 4'b0001, 32, 32);
    wait_cycles(1500);
    chan[TileA][0].destroy_left = flits;
    wait_cycles(3000);
    src[TileA][0].gen_remaining = 0;
    wait_drain(100000);
    dup = 0;
    foreach (chan[TileB][0].log[i]) begin
      if (chan[TileB][0].log[i].header.ack_type == AckNak) begin
        int s;
        s = int'(chan[TileB][0].log[i].header.ack_seq);
        if (naked.exists(s)) dup++;
        naked[s] = 1;
      end
    end
    read_counter(TileA, 0, CntGoBackN, gbn);
    read_counter(TileB, 0, CntNakSent, naks);
    lmg_tb_log::info($sformatf("burst%0d: %0d flits destroyed (%0d data), B sent %0d NAKs (%0d distinct, %0d repeated), A go-back-N %0d",
                               flits, chan[TileA][0].destroyed, chan[TileA][0].destroyed_data, naks, naked.size(), dup, gbn));
    if (dup != 0) lmg_tb_log::fail("burst: a hole was NAKed more than once");
    if (chan[TileA][0].destroyed_data >= 9 && gbn == 0) lmg_tb_log::fail("burst: nine or more holes but no go-back-N");
    if (naked.size() < 9) lmg_tb_log::fail($sformatf("burst: only %0d holes NAKed", naked.size()));
    finish_test();
  endtask

  task automatic measure_granules(int t, int p, int warmup, int window, output real rate);
    longint start;
    longint total_before;
    longint total_after;
    wait_cycles(warmup);
    total_before = 0;
    for (int v = 0; v < NumVcs; v++) total_before += sb.granules[sb.stream(t, p, v)];
    start = cycle;
    goodput_probe_clear();
    gp_count = 1'b1;
    wait_cycles(window);
    gp_count = 1'b0;
    total_after = 0;
    for (int v = 0; v < NumVcs; v++) total_after += sb.granules[sb.stream(t, p, v)];
    rate = real'(total_after - total_before) / real'(cycle - start);
  endtask

  task automatic test_goodput();
    int window;
    real clean;
    real noisy;
    real ratio;
    bit failed;
    if (!$value$plusargs("window=%d", window)) window = 20000;
    set_channels(16, 0, 1'b0);
    bring_up(1'b0);
    failed = 1'b0;
    for (bit [1:0] pass = 0; pass < 2; pass++) begin
      bit mixed;
      mixed = pass[0];
      configure_traffic(TileA, 0, 1000000, mixed ? 4'hF : 4'h1, mixed ? 1 : 32, 32);
      src[TileA][0].gen_depth = 4;
      all_faults(0);
      measure_granules(TileB, 0, 2000, window, clean);
      goodput_probe_report(mixed ? "mixed VCs error-free" : "one VC error-free");
      chan[TileA][0].flit_error_ppm = 10000;
      chan[TileB][0].flit_error_ppm = 10000;
      measure_granules(TileB, 0, 2000, window, noisy);
      goodput_probe_report(mixed ? "mixed VCs at 1e-2" : "one VC at 1e-2");
      all_faults(0);
      ratio = clean > 0 ? noisy / clean : 0.0;
      lmg_tb_log::info($sformatf("goodput %s: error-free %0.2f granules/cycle (%0.1f bytes), at 1e-2 %0.2f, ratio %0.3f (target at least 0.95)",
                                 mixed ? "mixed VCs" : "one VC", clean, clean * 16.0, noisy, ratio));
      if (ratio < 0.95) failed = 1'b1;
      src[TileA][0].gen_remaining = 0;
      wait_drain(100000);
    end
    if (failed) lmg_tb_log::fail("goodput below 95% of error-free");
    finish_test();
  endtask

  task automatic test_gbn_1e3();
    int flits;
    logic [31:0] gbn_a;
    logic [31:0] gbn_b;
    logic [31:0] replay_a;
    longint next_report;
    if (!$value$plusargs("flits=%d", flits)) flits = 200000;
    max_cycles = 4 * longint'(flits) + 200000;
    set_channels(16, 0, 1'b0);
    bring_up(1'b0);
    configure_traffic(TileA, 0, 1 << 30, 4'h1, 32, 32);
    src[TileA][0].gen_depth = 4;
    configure_traffic(TileB, 0, 1 << 30, 4'hF, 1, 32);
    chan[TileA][0].flit_error_ppm = 1000;
    chan[TileB][0].flit_error_ppm = 1000;
    next_report = 20000;
    while (chan[TileA][0].flits < longint'(flits)) begin
      wait_cycles(1000);
      if (chan[TileA][0].flits >= next_report) begin
        lmg_tb_log::info($sformatf("gbn_1e3: %0d of %0d flits, %0d destroyed", chan[TileA][0].flits, flits, chan[TileA][0].destroyed));
        next_report += 20000;
      end
    end
    src[TileA][0].gen_remaining = 0;
    src[TileB][0].gen_remaining = 0;
    all_faults(0);
    wait_drain(100000);
    read_counter(TileA, 0, CntGoBackN, gbn_a);
    read_counter(TileB, 0, CntGoBackN, gbn_b);
    read_counter(TileA, 0, CntReplay, replay_a);
    lmg_tb_log::info($sformatf("gbn_1e3: %0d flits A->B, %0d destroyed, A replays %0d, go-back-N A %0d B %0d (target 0)",
                               chan[TileA][0].flits, chan[TileA][0].destroyed, replay_a, gbn_a, gbn_b));
    if (gbn_a != 0 || gbn_b != 0) lmg_tb_log::fail("gbn_1e3: go-back-N passes at a flit error rate of 1e-3");
    finish_test();
  endtask

  task automatic test_nak_latency();
    int worst;
    int samples;
    set_channels(16, 0, 1'b0);
    bring_up(1'b0);
    chan[TileA][0].log_enable = 1'b1;
    chan[TileB][0].log_enable = 1'b1;
    configure_traffic(TileA, 0, 1 << 30, 4'h1, 32, 32);
    for (int i = 0; i < 20; i++) begin
      wait_cycles(500);
      chan[TileA][0].destroy_left = 1;
    end
    wait_cycles(500);
    src[TileA][0].gen_remaining = 0;
    wait_drain(50000);
    worst = 0;
    samples = 0;
    foreach (chan[TileB][0].log[i]) begin
      lmg_flit_rec_t nak;
      longint arrival;
      nak = chan[TileB][0].log[i];
      if (nak.header.ack_type != AckNak || nak.destroyed) continue;
      arrival = nak.second_cycle + longint'(chan[TileB][0].delay);
      foreach (chan[TileA][0].log[j]) begin
        lmg_flit_rec_t rec;
        rec = chan[TileA][0].log[j];
        if (rec.first_cycle >= arrival && rec.header.data && rec.header.seq == nak.header.ack_seq) begin
          int latency;
          latency = int'(rec.first_cycle - arrival);
          lmg_tb_log::info($sformatf("nak_latency: NAK of %0d at A in cycle %0d, replay on the lanes %0d cycles later", nak.header.ack_seq, arrival, latency));
          if (latency > worst) worst = latency;
          samples++;
          break;
        end
      end
    end
    lmg_tb_log::info($sformatf("nak_latency: worst %0d cycles over %0d NAKs (target at most 24)", worst, samples));
    if (samples == 0) lmg_tb_log::fail("nak_latency: no NAK followed by a replay");
    if (worst > 24) lmg_tb_log::fail($sformatf("nak_latency: %0d cycles above 24", worst));
    finish_test();
  endtask

  task automatic test_retrain_mid_traffic();
    logic [31:0] retrains;
    set_channels(16, 2, 1'b0);
    lost.enable = 1'b1;
    bring_up(1'b0);
    traffic_all(200, '1);
    wait_cycles(2000);
    lmg_tb_log::info("retrain_mid_traffic: software retrain on A port 1, lock loss on A->B port 2");
    reg_write(TileA, port_reg(1, RegPortCtrl), CtrlEnable | CtrlRetrain);
    chan[TileA][2].corrupt_left = 300;
    wait_cycles(3000);
    wait_links('1, 40000);
    wait_drain(200000);
    read_counter(TileA, 1, CntRetrain, retrains);
    if (retrains == 0) lmg_tb_log::fail("retrain_mid_traffic: no retrain counted on A port 1");
    read_counter(TileB, 2, CntRetrain, retrains);
    if (retrains == 0) lmg_tb_log::fail("retrain_mid_traffic: no retrain counted on B port 2");

    // A retrain re-initializes nothing, so no message is counted lost
    check_lost("retrain_mid_traffic");
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (lost.reinits[t][p] != 1) begin
          lmg_tb_log::fail($sformatf("retrain_mid_traffic: tile %s port %0d re-initialized %0d times, once expected at bring-up",
                                     tile_name(t), p, lost.reinits[t][p]));
        end
      end
    end
    finish_test();
  endtask

  task automatic test_retrain_mid_replay();
    logic [31:0] replays;
    set_channels(16, 0, 1'b0);
    bring_up(1'b0);
    configure_traffic(TileA, 0, 400, 4'hF, 16, 32);
    src[TileA][0].gen_depth = 4;
    chan[TileA][0].flit_error_ppm = 50000;
    wait_cycles(1500);
    chan[TileA][0].destroy_left = 6;
    wait_cycles(chan[TileA][0].delay + 20);
    lmg_tb_log::info("retrain_mid_replay: retrain requested with replays outstanding");
    reg_write(TileB, port_reg(0, RegPortCtrl), CtrlEnable | CtrlRetrain);
    wait_cycles(2000);
    chan[TileA][0].corrupt_left = 200;
    wait_cycles(2000);
    chan[TileA][0].flit_error_ppm = 0;
    wait_links('1, 40000);
    wait_drain(200000);
    read_counter(TileA, 0, CntReplay, replays);
    lmg_tb_log::info($sformatf("retrain_mid_replay: %0d replays on A port 0", replays));
    if (replays == 0) lmg_tb_log::fail("retrain_mid_replay: no replay before the retrain");
    finish_test();
  endtask

  task automatic test_retrain_noisy();
    set_channels(16, 4, 1'b1);
    for (int t = 0; t < NumTiles; t++) for (int p = 0; p < NumPorts; p++) chan[t][p].bit_flip_ppm = 20000;
    bring_up(1'b0);
    for (int round = 0; round < 3; round++) begin
      lmg_tb_log::info($sformatf("retrain_noisy: forced retrain %0d on every port with training words corrupted", round));
      for (int p = 0; p < NumPorts; p++) chan[TileA][p].corrupt_left = 200;
      wait_cycles(4000);
      wait_links('1, 60000);
    end
    clear_all_faults();
    traffic_all(40, '1);
    wait_drain(100000);
    finish_test();
  endtask

  // Core reset of tile t with everything in flight made droppable, until the links are back.
  // With flush set the crossbar on t drops what it was sending, otherwise its sources carry on
  // inside their messages without a start.
  task automatic core_reset(int t, bit flush);
    sb.make_lossy();
    rst_n[t] <= 1'b0;
    note_core_reset(t);
    if (flush) for (int p = 0; p < NumPorts; p++) src[t][p].flush();
    quiet_sinks(t, 1'b1);
    wait_cycles(60);
    rst_n[t] <= 1'b1;
    wait_cycles(2);
    quiet_sinks(t, 1'b0);
    wait_cycles(100);
    wait_links('1, 60000);
  endtask

  // Core reset of tile B alone; the crossbar on B drops what it was sending. Every flit from B
  // that follows a lost one is held by A in its reorder buffer until A re-initializes.
  task automatic test_reset_core_mid_traffic();
    int held[NumPorts];
    set_channels(16, 0, 1'b0);
    lost.enable = 1'b1;
    bring_up(1'b0);
    traffic_all(2400, '1);
    wait_cycles(3000);
    lmg_tb_log::info("reset_core_mid_traffic: every copy of the next data flit from B destroyed, flits behind it held by A");
    for (int p = 0; p < NumPorts; p++) chan[TileB][p].kill_next(1, -1);
    wait_cycles(400);
    for (int p = 0; p < NumPorts; p++) begin
      held[p] = $countones(probe_reorder_held[TileA][p]);
      chan[TileB][p].release_seq(chan[TileB][p].picked_seq);
    end
    lmg_tb_log::info($sformatf("reset_core_mid_traffic: core reset of tile B, A holds %0d, %0d, %0d and %0d flits",
                               held[0], held[1], held[2], held[3]));
    if (sources_idle()) lmg_tb_log::fail("reset_core_mid_traffic: the sources were idle at the reset");
    core_reset(TileB, 1'b1);
    wait_cycles(500);
    sb.lossy = 1'b0;
    lmg_tb_log::info("reset_core_mid_traffic: links re-initialized, traffic after this point must be exact");
    traffic_all(60, '1);
    wait_drain(200000);
    sb.drop_lossy();
    lmg_tb_log::info($sformatf("reset_core_mid_traffic: %0d lossy messages lost, %0d delivered error-marked", sb.lost, sb.truncated));
    check_lost("reset_core_mid_traffic");
    for (int p = 0; p < NumPorts; p++) begin
      if (lost.held_flits[TileA][p] == 0 || lost.held_starts[TileA][p] == 0 || lost.rx_lost[TileA][p] == 0) begin
        lmg_tb_log::fail($sformatf("reset_core_mid_traffic: A port %0d re-initialized with %0d flits and %0d message starts held, %0d messages dropped",
                                   p, lost.held_flits[TileA][p], lost.held_starts[TileA][p], lost.rx_lost[TileA][p]));
      end
    end
    finish_test();
  endtask

  // Core reset of tile A while its sources are inside messages; they carry on without a start
  task automatic test_reset_core_mid_message();
    set_channels(16, 0, 1'b0);
    lost.enable = 1'b1;
    bring_up(1'b0);
    for (int p = 0; p < NumPorts; p++) src[TileA][p].valid_pct = 50;
    traffic_all(1000, '1, 16, 32);
    wait_cycles(2000);
    for (int t = 0; t < NumTiles; t++) for (int p = 0; p < NumPorts; p++) snk[t][p].ready_pct = 60;
    wait_cycles(500);
    lmg_tb_log::info("reset_core_mid_message: core reset of tile A with s_axis and m_axis messages open");
    if (sources_idle()) lmg_tb_log::fail("reset_core_mid_message: the sources were idle at the reset");
    core_reset(TileA, 1'b0);
    wait_cycles(500);
    sb.lossy = 1'b0;
    traffic_all(60, '1);
    wait_drain(200000);
    lmg_tb_log::info($sformatf("reset_core_mid_message: %0d lossy messages lost, %0d delivered error-marked", sb.lost, sb.truncated));
    check_lost("reset_core_mid_message");
    begin
      int dropped;
      dropped = 0;
      for (int p = 0; p < NumPorts; p++) dropped += lost.expected(TileB, p);
      if (dropped == 0) lmg_tb_log::fail("reset_core_mid_message: B dropped no message at its re-initialization");
    end
    finish_test();
  endtask

  // Wait until every receive buffer of both tiles holds more than half its size on every VC
  task automatic wait_buffers_half(string name, int timeout);
    longint start;
    start = cycle;
    forever begin
      int least;
      least = BufferGranules;
      for (int t = 0; t < NumTiles; t++) begin
        for (int p = 0; p < NumPorts; p++) begin
          for (int v = 0; v < NumVcs; v++) if (int'(probe_held[t][p][v]) < least) least = int'(probe_held[t][p][v]);
        end
      end
      if (least > BufferGranules / 2) begin
        lmg_tb_log::info($sformatf("%s: every receive buffer holds more than %0d granules (least %0d) after %0d cycles",
                                   name, BufferGranules / 2, least, cycle - start));
        break;
      end
      if (cycle - start > longint'(timeout)) begin
        lmg_tb_log::fail($sformatf("%s: a receive buffer holds only %0d granules after %0d cycles of backpressure",
                                   name, least, cycle - start));
      end
      wait_cycles(16);
    end
  endtask

  // Once both tiles are idle, every VC of every port must have its whole buffer as credit again
  task automatic wait_full_credit(string name, int timeout);
    longint start;
    start = cycle;
    forever begin
      string short;
      short = "";
      for (int t = 0; t < NumTiles; t++) begin
        for (int p = 0; p < NumPorts; p++) begin
          for (int v = 0; v < NumVcs; v++) begin
            if (int'(probe_credit[t][p][v]) != BufferGranules) begin
              short = {short, $sformatf(" %s%0d.%0d=%0d", tile_name(t), p, v, probe_credit[t][p][v])};
            end
          end
        end
      end
      if (short == "") break;
      if (cycle - start > longint'(timeout)) begin
        lmg_tb_log::fail($sformatf("%s: credit not back to %0d granules %0d cycles after the drain:%s",
                                   name, BufferGranules, cycle - start, short));
      end
      wait_cycles(16);
    end
    lmg_tb_log::info($sformatf("%s: credit is %0d granules on every VC of every port", name, BufferGranules));
  endtask

  // Both tiles hold m_vc_ready low until every receive buffer is more than half full, then
  // tile reset_tile is reset (or, with retrain set, retrains every port), fresh traffic is sent
  // into the kept messages, and the backpressure is released
  task automatic credit_hold(string name, int reset_tile, bit retrain);
    int peer;
    longint kept;
    logic [31:0] value;
    peer = 1 - reset_tile;
    set_channels(16, 0, 1'b0);
    lost.enable = 1'b1;
    bring_up(1'b0);
    credit_watch = 1'b1;

    // Move the freed counts away from zero first
    traffic_all(80, '1, 1, 32);
    wait_drain(100000);

    // Fill every receive buffer behind m_vc_ready held low
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        snk[t][p].vc_force_low = '1;
        src[t][p].gen_depth = 400;
      end
    end
    wait_cycles(16);
    traffic_all(320, '1, 24, 32);
    wait_buffers_half(name, 20000);
    wait_cycles(400);
    foreach (reinit_seen[t, p]) reinit_seen[t][p] = 0;

    if (retrain) begin
      lmg_tb_log::info($sformatf("%s: retrain of every port of tile %s with the buffers held", name, tile_name(reset_tile)));
      for (int p = 0; p < NumPorts; p++) reg_write(reset_tile, port_reg(p, RegPortCtrl), CtrlEnable | CtrlRetrain);
      wait_cycles(2000);
      wait_links('1, 60000);
      for (int p = 0; p < NumPorts; p++) begin
        read_counter(reset_tile, p, CntRetrain, value);
        if (value == 0) lmg_tb_log::fail($sformatf("%s: no retrain counted on tile %s port %0d", name, tile_name(reset_tile), p));
        if (reinit_seen[TileA][p] != 0 || reinit_seen[TileB][p] != 0) begin
          lmg_tb_log::fail($sformatf("%s: port %0d re-initialized on a retrain", name, p));
        end
      end
    end else begin
      lmg_tb_log::info($sformatf("%s: core reset of tile %s with the buffers held", name, tile_name(reset_tile)));
      keep_check_tile = peer;
      core_reset(reset_tile, 1'b1);
      keep_check_tile = -1;
      for (int p = 0; p < NumPorts; p++) begin
        if (reinit_seen[peer][p] != 1) begin
          lmg_tb_log::fail($sformatf("%s: tile %s port %0d re-initialized %0d times after the reset",
                                     name, tile_name(peer), p, reinit_seen[peer][p]));
        end
      end
      kept = 0;
      foreach (kept_granules[t, p, v]) if (t == peer) kept += longint'(kept_granules[t][p][v]);
      lmg_tb_log::info($sformatf("%s: tile %s kept %0d granules of complete messages over its receive buffers",
                                 name, tile_name(peer), kept));
      if (kept <= longint'(NumPorts * NumVcs * BufferGranules / 2)) begin
        lmg_tb_log::fail($sformatf("%s: only %0d granules kept, the buffers were not more than half full", name, kept));
      end
      wait_cycles(500);
      sb.lossy = 1'b0;
    end

    // Fresh traffic into the kept messages, which must arrive exactly
    lmg_tb_log::info($sformatf("%s: fresh traffic with m_vc_ready still low", name));
    for (int t = 0; t < NumTiles; t++) for (int p = 0; p < NumPorts; p++) src[t][p].gen_depth = 2;
    traffic_all(60, '1, 1, 32);
    wait_cycles(3000);
    for (int t = 0; t < NumTiles; t++) for (int p = 0; p < NumPorts; p++) snk[t][p].vc_force_low = '0;
    wait_drain(300000);
    wait_full_credit(name, 20000);
    if (!retrain) sb.drop_lossy();
    sum_counter(peer, CntLostMessage, kept);
    lmg_tb_log::info($sformatf("%s: %0d messages delivered, %0d lost, %0d error-marked, lost_message %0d on tile %s",
                               name, sb.delivered, sb.lost, sb.truncated, kept, tile_name(peer)));
    if (retrain && (sb.lost != 0 || sb.truncated != 0)) lmg_tb_log::fail($sformatf("%s: messages lost on a retrain", name));
    check_lost(name);
    credit_watch = 1'b0;
    finish_test();
  endtask

  task automatic test_reset_apb_alone();
    logic [31:0] rdata;
    bit slverr;
    set_channels(16, 0, 1'b0);
    bring_up(1'b0);
    reg_write(TileA, port_reg(1, RegVcWeight), 32'h2131);
    reg_write(TileA, RegScratch, 32'h600D_CAFE);
    traffic_all(100, '1);
    wait_cycles(1500);
    lmg_tb_log::info("reset_apb_alone: APB reset of tile A");
    @(posedge pclk);
    presetn[TileA] <= 1'b0;
    repeat (8) @(posedge pclk);
    presetn[TileA] <= 1'b1;
    // An APB reset alone leaves the core running, so the first access completes normally
    apb[TileA].access(1'b0, 16'(RegId), '0, 1'b1, rdata, slverr);
    lmg_tb_log::info($sformatf("reset_apb_alone: first access after APB reset: data %08h slverr %0d", rdata, slverr));
    if (slverr || rdata != IdValue) lmg_tb_log::fail($sformatf("reset_apb_alone: first access after APB reset read %08h slverr %0d", rdata, slverr));
    reg_expect(TileA, RegId, IdValue);
    reg_expect(TileA, port_reg(1, RegVcWeight), 32'h2131, 32'hFFFF);
    reg_expect(TileA, RegScratch, 32'h600D_CAFE);
    wait_drain(200000);
    finish_test();
  endtask

  task automatic test_reset_first_access();
    logic [31:0] rdata;
    bit slverr;
    set_channels(16, 0, 1'b0);
    bring_up(1'b0);

    // Core reset: the first access may see PSLVERR, a later one must not
    quiet_sinks(TileA, 1'b1);
    rst_n[TileA] <= 1'b0;
    note_core_reset(TileA);
    wait_cycles(30);
    @(posedge pclk);
    rst_n[TileA] <= 1'b1;
    apb[TileA].access(1'b0, 16'(RegId), '0, 1'b1, rdata, slverr);
    lmg_tb_log::info($sformatf("reset_first_access: first access after core reset: data %08h slverr %0d", rdata, slverr));
    if (!slverr && rdata != IdValue) lmg_tb_log::fail("reset_first_access: wrong ID without PSLVERR after core reset");
    repeat (10) @(posedge pclk);
    quiet_sinks(TileA, 1'b0);
    reg_expect(TileA, RegId, IdValue);

    // APB reset
    @(posedge pclk);
    presetn[TileB] <= 1'b0;
    repeat (4) @(posedge pclk);
    presetn[TileB] <= 1'b1;
    apb[TileB].access(1'b0, 16'(RegId), '0, 1'b1, rdata, slverr);
    lmg_tb_log::info($sformatf("reset_first_access: first access after APB reset: data %08h slverr %0d", rdata, slverr));
    if (slverr || rdata != IdValue) lmg_tb_log::fail("reset_first_access: first access after APB reset failed");
    reg_expect(TileB, RegId, IdValue);

    // Both resets together
    @(posedge pclk);
    quiet_sinks(TileB, 1'b1);
    presetn[TileB] <= 1'b0;
    rst_n[TileB] <= 1'b0;
    note_core_reset(TileB);
    repeat (6) @(posedge pclk);
    presetn[TileB] <= 1'b1;
    rst_n[TileB] <= 1'b1;
    apb[TileB].access(1'b1, 16'(RegScratch), 32'h1234_5678, 1'b1, rdata, slverr);
    lmg_tb_log::info($sformatf("reset_first_access: first write after both resets: slverr %0d", slverr));
    repeat (10) @(posedge pclk);
    quiet_sinks(TileB, 1'b0);
    reg_expect(TileB, RegScratch, slverr ? 32'h0 : 32'h1234_5678);
    wait_links('1, 60000);
    traffic_all(10, '1);
    wait_drain(50000);
    finish_test();
  endtask

  task automatic test_reset_apb_in_core_reset();
    set_channels(16, 0, 1'b0);
    bring_up(1'b0);
    reg_write(TileA, RegScratch, 32'h0000_0042);
    quiet_sinks(TileA, 1'b1);
    rst_n[TileA] <= 1'b0;
    note_core_reset(TileA);
    wait_cycles(10);
    apb[TileA].expect_error(1'b0, 16'(RegId));
    apb[TileA].expect_error(1'b1, 16'(RegScratch));
    apb[TileA].expect_error(1'b0, 16'(port_reg(0, RegStatus)));
    rst_n[TileA] <= 1'b1;
    repeat (10) @(posedge pclk);
    quiet_sinks(TileA, 1'b0);
    reg_expect(TileA, RegScratch, 0);
    wait_links('1, 60000);
    traffic_all(10, '1);
    wait_drain(50000);
    finish_test();
  endtask

  task automatic test_idle_gaps();
    longint total;
    set_channels(16, 0, 1'b0);
    bring_up(1'b0);
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        src[t][p].gap_cycles = 300;
        src[t][p].gen_depth = 1;
      end
    end
    traffic_all(15, '1);
    wait_drain(100000);
    for (int t = 0; t < NumTiles; t++) begin
      foreach (CntIdle[i]) begin
        sum_counter(t, CntIdle[i], total);
        if (total != 0) lmg_tb_log::fail($sformatf("idle_gaps: tile %s %s = %0d without errors", tile_name(t), CntIdle[i], total));
      end
    end
    finish_test();
  endtask

  task automatic test_red_formats();
    lmg_red_ctx_cfg list[$];
    set_channels(16, 0, 1'b0);
    red_bring_up();
    for (int f = 0; f < 3; f++) begin
      for (int o = 0; o < 3; o++) begin
        lmg_red_ctx_cfg one[$];
        red_contexts(1, 2 + (f + o) % 3, 2 + (f + o) % 3, 4, 6, f, o, '1, one);
        one[0].id = 3 * f + o;
        for (int p = 0; p < NumPorts; p++) one[0].slot_base[p] = 4 * (3 * f + o);
        list.push_back(one[0]);
      end
    end
    red_program(list, '1);
    wait_drain(100000);
    red_check_counters(total_chunks(list));
    lmg_tb_log::info($sformatf("red_formats: %0d results checked bit for bit on four ports", red.results_checked));
    finish_test();
  endtask

  task automatic test_red_many_contexts();
    lmg_red_ctx_cfg list[$];
    set_channels(16, 0, 1'b0);
    red_bring_up();
    red_contexts(64, 2, 4, 3, 5, -1, -1, '1, list);
    red_program(list, '1, 1500);
    wait_drain(200000);
    red_check_counters(total_chunks(list));
    lmg_tb_log::info($sformatf("red_many_contexts: %0d results checked", red.results_checked));
    finish_test();
  endtask

  // Rank 0 late and on a port whose link keeps replaying
  task automatic test_red_rank0_last();
    lmg_red_ctx_cfg list[$];
    logic [31:0] replays;
    set_channels(16, 0, 1'b0);
    red_bring_up();
    red_contexts(8, 4, 4, 8, 12, 0, 0, '1, list);
    foreach (list[i]) begin
      for (int r = 0; r < MaxRanks; r++) list[i].rank_port[r] = (r + (i < 4 ? 0 : 1)) % NumPorts;
    end
    chan[TileA][0].flit_error_ppm = 50000;
    red_program(list, '1, 2000);
    wait_drain(200000);
    chan[TileA][0].flit_error_ppm = 0;
    read_counter(TileA, 0, CntReplay, replays);
    lmg_tb_log::info($sformatf("red_rank0_last: %0d results checked, %0d replays on the rank 0 port", red.results_checked, replays));
    red_check_counters(total_chunks(list));
    finish_test();
  endtask

  // Engine mode takes contributions while a link-mode port holds its results back
  task automatic test_red_vc2_modes();
    lmg_red_ctx_cfg list[$];
    logic [31:0] discards;
    set_channels(16, 0, 1'b0);
    red_bring_up();
    red_contexts(8, 4, 4, 6, 20, -1, -1, '1, list);
    snk[TileA][0].vc_force_low = 4'b0100;
    red_program(list, '1);
    wait_cycles(4000);
    for (int p = 0; p < NumPorts; p++) begin
      int spent;
      spent = 0;
      foreach (list[i]) spent += accel[p].next_chunk[list[i].id];
      lmg_tb_log::info($sformatf("red_vc2_modes: port %0d sent %0d contributions with A m_vc_ready[2] of port 0 low", p, spent));
      if (spent < 6 * list.size()) lmg_tb_log::fail($sformatf("red_vc2_modes: contributions on port %0d stopped before the staging slots filled", p));
    end

    // Anything but a contribution on VC 2 at an engine-mode port is discarded
    begin
      lmg_msg m;
      m = src[TileA][1].data_message(VcReduction, 3);
      m.kind = MsgDiscard;
      src[TileA][1].queue_message(m);
    end
    snk[TileA][0].vc_force_low = '0;
    wait_drain(200000);
    read_counter(TileB, 1, CntVc2Discard, discards);
    if (discards != 1) lmg_tb_log::fail($sformatf("red_vc2_modes: vc2_discard %0d at B port 1, expected 1", discards));
    // The engine counts every VC 2 message it discards, the non-contribution included
    red_check_counters(total_chunks(list), 1);
    finish_test();
  endtask

  // A masked port with its link down, then a stalled port that stalls the engine without loss
  task automatic test_red_port_mask();
    lmg_red_ctx_cfg list[$];
    set_channels(16, 0, 1'b0);
    red_bring_up(4'b0111);
    red_contexts(12, 2, 3, 8, 40, -1, -1, 4'b0111, list);
    red_program(list, 4'b0111);
    wait_cycles(1500);
    lmg_tb_log::info("red_port_mask: stalling A m_axis port 1");
    snk[TileA][1].ready_pct = 0;
    wait_cycles(4000);
    snk[TileA][1].ready_pct = 100;
    wait_drain(200000);
    red_check_counters(total_chunks(list));
    finish_test();
  endtask

  // Results share B's transmit side of port 0 with full-rate s_axis traffic on VC 2
  task automatic test_red_vc2_mixed();
    lmg_red_ctx_cfg list[$];
    set_channels(16, 0, 1'b0);
    red_bring_up();
    red_contexts(8, 4, 4, 8, 24, -1, -1, '1, list);
    configure_traffic(TileB, 0, 300, 4'b0100, 1, 32);
    src[TileB][0].gen_depth = 4;
    red_program(list, '1);
    wait_drain(200000);
    lmg_tb_log::info($sformatf("red_vc2_mixed: mid-message TREADY stalls on B port 0 VC 2: %0d", mid_stalls));
    if (mid_stalls != 0) lmg_tb_log::fail("red_vc2_mixed: TREADY dropped inside a message started under s_vc_ready[2]");
    red_check_counters(total_chunks(list));
    finish_test();
  endtask

  // Count TREADY low inside a VC 2 message on B port 0
  always @(posedge clk) begin
    if (tb_ready && s_axis_req[TileB][0].tvalid && !s_axis_req[TileB][0].tuser[TuserStart] &&
        s_axis_req[TileB][0].tuser[1:0] == 2'(VcReduction) && s_axis_rsp[TileB][0].tready !== 1'b1) begin
      mid_stalls++;
    end
  end

  task automatic test_red_throughput();
    lmg_red_ctx_cfg list[$];
    int window;
    longint start_results;
    longint end_results;
    longint start;
    longint stalls;
    real rate;
    if (!$value$plusargs("window=%d", window)) window = 4000;
    set_channels(16, 0, 1'b0);
    for (int p = 0; p < NumPorts; p++) begin
      int skew[NumLanes];
      foreach (skew[l]) skew[l] = (p * 2 + l) % 9;
      chan[TileA][p].configure(16, skew, 1'b0);
    end
    red_bring_up();
    red_contexts(4, 4, 4, 60, (window + 4000) / 8 + 64, 1, 0, '1, list);
    foreach (list[i]) for (int r = 0; r < MaxRanks; r++) list[i].rank_port[r] = (r + i) % NumPorts;
    for (int p = 0; p < NumPorts; p++) accel[p].depth = 4;
    red_program(list, '1);
    wait_cycles(2000);
    start_results = red.next_result_total(0);
    for (int p = 0; p < NumPorts; p++) src[TileA][p].stall_cycles[VcReduction] = 0;
    start = cycle;
    wait_cycles(window);
    end_results = red.next_result_total(0);
    stalls = 0;
    for (int p = 0; p < NumPorts; p++) stalls += src[TileA][p].stall_cycles[VcReduction];
    rate = real'(end_results - start_results) / real'(cycle - start);
    lmg_tb_log::info($sformatf("red_throughput: %0.3f chunks per cycle at A port 0 (target 0.5), %0d s_axis VC 2 stall cycles over four ports",
                               rate, stalls));
    if (end_results - start_results < (cycle - start) / 2 - 2) lmg_tb_log::fail("red_throughput: below one chunk per two cycles");

    // Same stream through a residue error and replays on the rank 0 port
    reg_write(TileB, RedBase + RegRedInject, 32'h8000_0105);
    chan[TileA][0].flit_error_ppm = 20000;
    wait_drain(400000);
    chan[TileA][0].flit_error_ppm = 0;
    red_check_counters(total_chunks(list));
    finish_test();
  endtask

  task automatic test_red_error_seeds();
    lmg_red_ctx_cfg list[$];
    set_channels(16, 0, 1'b0);
    red_bring_up();
    red.compare_runs = 1'b1;
    red_contexts(8, 2, 4, 6, 16, -1, -1, '1, list);
    for (int run = 0; run < 2; run++) begin
      for (int t = 0; t < NumTiles; t++) begin
        for (int p = 0; p < NumPorts; p++) begin
          chan[t][p].reseed(seed * 977 + longint'(run * 131 + t * 7 + p));
          chan[t][p].flit_error_ppm = 10000;
          chan[t][p].flit_flip_ppm = 20000;
        end
      end
      if (run > 0) begin
        foreach (list[i]) reg_write(TileB, ctx_reg(list[i].id, 'h00), list[i].cfg_word(1'b0));
        red.restart();
        for (int p = 0; p < NumPorts; p++) accel[p].clear();
      end
      lmg_tb_log::info($sformatf("red_error_seeds: run %0d with error seed %0d", run, run));
      red_program(list, '1);
      wait_drain(200000);
      clear_all_faults();
    end
    lmg_tb_log::info($sformatf("red_error_seeds: %0d results checked, both runs bit-identical", red.results_checked));
    finish_test();
  endtask

  task automatic test_red_residue();
    lmg_red_ctx_cfg list[$];
    logic [31:0] residues;
    logic [31:0] inject;
    int          arms;
    set_channels(16, 0, 1'b0);
    red_bring_up();
    red_contexts(8, 2, 4, 6, 24, -1, -1, '1, list);
    red_program(list, '1);

    // Arm only when the previous arm has issued, so that no arm is overwritten
    arms = 0;
    for (int i = 0; i < 6; i++) begin
      wait_cycles(300);
      reg_read(TileB, RedBase + RegRedInject, inject);
      if (!inject[31]) begin
        reg_write(TileB, RedBase + RegRedInject, 32'h8000_0000 | (32'(i % 3) << 8) | 32'(test_rng.range(0, 31)));
        arms++;
      end
    end
    wait_drain(200000);

    // Compare the count with the arms that issued
    reg_read(TileB, RedBase + RegRedInject, inject);
    if (inject[31]) arms--;
    reg_read(TileB, RedBase + RegRedResidues, residues);
    lmg_tb_log::info($sformatf("red_residue: %0d residue errors counted for %0d issued injections", residues, arms));
    if (arms == 0) lmg_tb_log::fail("red_residue: no injection issued");
    if (residues != 32'(arms)) lmg_tb_log::fail("red_residue: RESIDUES does not match the injections that issued");
    red_check_counters(total_chunks(list));
    finish_test();
  endtask

  // Core reset of tile A in mid-traffic: only null flits until new keys, and no (key, IV) reuse
  task automatic test_sec_reset_rekey();
    logic [31:0] value;
    longint nulls;
    longint pairs_before;
    if (!TbCfg.EnableSec) lmg_tb_log::fail("sec_reset_rekey: security not in this build");
    set_channels(16, 0, 1'b0);
    bring_up(1'b0);
    traffic_all(400, '1);
    wait_cycles(3000);
    pairs_before = iv.pairs;
    lmg_tb_log::info($sformatf("sec_reset_rekey: %0d (key, IV) pairs used, core reset of tile A", pairs_before));
    sb.make_lossy();
    rst_n[TileA] <= 1'b0;
    note_core_reset(TileA);
    for (int p = 0; p < NumPorts; p++) src[TileA][p].flush();
    quiet_sinks(TileA, 1'b1);
    wait_cycles(60);
    rst_n[TileA] <= 1'b1;
    wait_cycles(2);
    quiet_sinks(TileA, 1'b0);

    // Queue traffic on both tiles so that a missing key gate would show as data flits
    wait_cycles(100);
    traffic_all(60, '1);
    sec_hold_cycles = 3000;
    sec_strict_on_link = 1'b1;
    wait_links('1, 60000);
    sec_hold_cycles = 0;
    nulls = 0;
    for (int t = 0; t < NumTiles; t++) for (int p = 0; p < NumPorts; p++) nulls += chan[t][p].rekey_nulls;
    lmg_tb_log::info($sformatf("sec_reset_rekey: %0d null flits and no data flit between re-initialization and key load", nulls));
    if (nulls == 0) lmg_tb_log::fail("sec_reset_rekey: no flit seen between the re-initialization and the key load");
    for (int p = 0; p < NumPorts; p++) begin
      reg_read(TileB, sec_reg(p, RegSecIrqStatus), value);
      if (!value[2]) lmg_tb_log::fail($sformatf("sec_reset_rekey: tile B port %0d IRQ_STATUS %08h lacks keys cleared", p, value));
    end
    wait_cycles(500);
    sb.lossy = 1'b0;
    traffic_all(100, '1);
    wait_drain(200000);
    sb.drop_lossy();
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        reg_read(t, sec_reg(p, RegSecTagErrors), value);
        if (value != 0) lmg_tb_log::fail($sformatf("sec_reset_rekey: tile %s port %0d TAG_ERRORS %0d", tile_name(t), p, value));
      end
    end
    lmg_tb_log::info($sformatf("sec_reset_rekey: %0d (key, IV) pairs, %0d identical resends, %0d flits opened, %0d messages decrypted, %0d lost, %0d error-marked",
                               iv.pairs, iv.resends, sealed_total(), wire_total(), sb.lost, sb.truncated));
    if (iv.pairs <= pairs_before) lmg_tb_log::fail("sec_reset_rekey: no data flit after the new keys");
    finish_test();
  endtask

  `include "tb_tests_mut.svh"
  `include "tb_tests_sec.svh"
  `include "tb_tests_corner.svh"
  `include "tb_tests_random.svh"
  `include "tb_tests_lsm.svh"
  `include "tb_tests_restart.svh"
  `include "tb_tests_axis.svh"

  //--------------------------------------------------------------------------------------------
  // Start-up and test selection
  //--------------------------------------------------------------------------------------------

  initial begin
    longint stall_arg;
    rst_n = '0;
    presetn = '0;
    tb_ready = 1'b0;
    cycle = 0;
    mid_stalls = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    if (!$value$plusargs("stall_cycles=%d", stall_arg)) stall_arg = 20000;
    stall_limit = stall_arg;
    lmg_tb_log::info($sformatf("tb_top: test %s seed %0d build reduction %0d security %0d",
                               test_name, seed, TbCfg.EnableReduction, TbCfg.EnableSec));
    test_rng = new(seed);
    sb = new();
    red = new();
    probe = new();
    iv = new();
    lost = new();
    sb.lost_model = lost;
    sb.red = red;
    sb.track_wire = TbCfg.EnableSec;
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        src[t][p] = new(t, p, seed * 1000 + longint'(t * 10 + p));
        src[t][p].sb = sb;
        src[t][p].probe = probe;
        snk[t][p] = new(t, p, seed * 2000 + longint'(t * 10 + p));
        snk[t][p].sb = sb;
        snk[t][p].probe = probe;
        chan[t][p] = new(t, p, seed * 3000 + longint'(t * 10 + p));
        chan[t][p].probe = probe;
        chan[t][p].sb = sb;
        if (TbCfg.EnableSec) chan[t][p].iv = iv;
      end
    end
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) chan[t][p].peer_sink = snk[1-t][p];
    end
    for (int p = 0; p < NumPorts; p++) accel[p] = new(p, red, seed * 4000 + longint'(p));
    apb[TileA] = new(apb_a, TileA);
    apb[TileB] = new(apb_b, TileB);
    apb_a.req = '0;
    apb_b.req = '0;
    for (int t = 0; t < NumTiles; t++) begin
      s_axis_req[t] = '0;
      m_axis_rsp[t] = '0;
      m_vc_ready[t] = '0;
      rx_lane_data[t] = '0;
      rx_lane_valid[t] = '0;
    end
    tb_ready = 1'b1;

    test_go = 1'b1;
    #1ps;
    if (!test_started) lmg_tb_log::fail($sformatf("unknown test %s", test_name));
    wait (test_returned);
    if (!test_done) lmg_tb_log::fail($sformatf("test %s returned without a verdict", test_name));
  end

  // Give each test a process of its own. Verilator inlines every task that a process calls into
  // the coroutine of that process, so one process calling every test compiled as one C++
  // function of about 160,000 lines.
`define LMG_TEST_PROCESS(NAME, CALL) \
  initial begin \
    wait (test_go); \
    if (test_name == NAME) begin \
      test_started = 1'b1; \
      CALL; \
      test_returned = 1'b1; \
    end \
  end

  `LMG_TEST_PROCESS("ref_selfcheck", test_ref_selfcheck())
  `LMG_TEST_PROCESS("smoke", test_smoke())
  `LMG_TEST_PROCESS("random_traffic", test_random_traffic())
  `LMG_TEST_PROCESS("vc_stall", test_vc_stall())
  `LMG_TEST_PROCESS("skew_bubbles", test_skew_bubbles())
  `LMG_TEST_PROCESS("latency", test_latency())
  `LMG_TEST_PROCESS("axis_rules", test_axis_rules())
  `LMG_TEST_PROCESS("axis_tlast32", test_axis_tlast32())
  `LMG_TEST_PROCESS("regs", test_regs())
  `LMG_TEST_PROCESS("fec_bitflip", test_fec_bitflip())
  `LMG_TEST_PROCESS("replay_random", test_replay_random())
  `LMG_TEST_PROCESS("acknak_loss", test_acknak_loss())
  `LMG_TEST_PROCESS("burst12", run_burst(12))
  `LMG_TEST_PROCESS("burst40", run_burst(40))
  `LMG_TEST_PROCESS("goodput", test_goodput())
  `LMG_TEST_PROCESS("gbn_1e3", test_gbn_1e3())
  `LMG_TEST_PROCESS("nak_latency", test_nak_latency())
  `LMG_TEST_PROCESS("retrain_mid_traffic", test_retrain_mid_traffic())
  `LMG_TEST_PROCESS("retrain_mid_replay", test_retrain_mid_replay())
  `LMG_TEST_PROCESS("retrain_noisy", test_retrain_noisy())
  `LMG_TEST_PROCESS("reset_core_mid_traffic", test_reset_core_mid_traffic())
  `LMG_TEST_PROCESS("reset_core_mid_message", test_reset_core_mid_message())
  `LMG_TEST_PROCESS("reset_credit_hold_a", credit_hold("reset_credit_hold_a", TileA, 1'b0))
  `LMG_TEST_PROCESS("reset_credit_hold_b", credit_hold("reset_credit_hold_b", TileB, 1'b0))
  `LMG_TEST_PROCESS("retrain_credit_hold", credit_hold("retrain_credit_hold", TileA, 1'b1))
  `LMG_TEST_PROCESS("reset_apb_alone", test_reset_apb_alone())
  `LMG_TEST_PROCESS("reset_first_access", test_reset_first_access())
  `LMG_TEST_PROCESS("reset_apb_in_core_reset", test_reset_apb_in_core_reset())
  `LMG_TEST_PROCESS("idle_gaps", test_idle_gaps())
  `LMG_TEST_PROCESS("red_formats", test_red_formats())
  `LMG_TEST_PROCESS("red_many_contexts", test_red_many_contexts())
  `LMG_TEST_PROCESS("red_rank0_last", test_red_rank0_last())
  `LMG_TEST_PROCESS("red_vc2_modes", test_red_vc2_modes())
  `LMG_TEST_PROCESS("red_port_mask", test_red_port_mask())
  `LMG_TEST_PROCESS("red_vc2_mixed", test_red_vc2_mixed())
  `LMG_TEST_PROCESS("red_throughput", test_red_throughput())
  `LMG_TEST_PROCESS("red_error_seeds", test_red_error_seeds())
  `LMG_TEST_PROCESS("red_residue", test_red_residue())
  `LMG_TEST_PROCESS("red_bad_checksum", test_red_bad_checksum())
  `LMG_TEST_PROCESS("sec_reset_rekey", test_sec_reset_rekey())
  `LMG_TEST_PROCESS("sec_key_rotation", test_sec_key_rotation())
  `LMG_TEST_PROCESS("sec_tag_attack", test_sec_tag_attack())
  `LMG_TEST_PROCESS("sec_tag_backlog", test_sec_tag_backlog())
  `LMG_TEST_PROCESS("sec_key_backlog", test_sec_key_backlog())
  `LMG_TEST_PROCESS("sec_forge_burst", test_sec_forge_burst())
  `LMG_TEST_PROCESS("sec_rx_key_refusal", test_sec_rx_key_refusal())
  `LMG_TEST_PROCESS("corner_wrap_replay", test_corner_wrap_replay())
  `LMG_TEST_PROCESS("corner_lost_ack", test_corner_lost_ack())
  `LMG_TEST_PROCESS("corner_lost_nak", test_corner_lost_nak())
  `LMG_TEST_PROCESS("corner_retrain_half_full", test_corner_retrain_half_full())
  `LMG_TEST_PROCESS("corner_gbn_queue_full", test_corner_gbn_queue_full())
  `LMG_TEST_PROCESS("corner_nak_third_replay", test_corner_nak_third_replay())
  `LMG_TEST_PROCESS("corner_rank0_held", test_corner_rank0_held())
  `LMG_TEST_PROCESS("corner_residue_last", test_corner_residue_last())
  `LMG_TEST_PROCESS("red_reinit_held", test_red_reinit_held())
  `LMG_TEST_PROCESS("random_regress", test_random_regress(int'(seed)))
  `LMG_TEST_PROCESS("lsm_train_timeout", test_lsm_train_timeout())
  `LMG_TEST_PROCESS("lsm_error_window", test_lsm_error_window())
  `LMG_TEST_PROCESS("lsm_lock_loss", test_lsm_lock_loss())
  `LMG_TEST_PROCESS("lsm_heartbeat", test_lsm_heartbeat())
  `LMG_TEST_PROCESS("lsm_replay_limit", test_lsm_replay_limit())
  `LMG_TEST_PROCESS("lsm_sw_peer", test_lsm_sw_peer())
  `LMG_TEST_PROCESS("lsm_resync_timeout", test_lsm_resync_timeout())
  `LMG_TEST_PROCESS("restart_burst", test_restart_burst())
  initial begin
    int unsigned run_seed;
    wait (test_go);
    if ($sscanf(test_name, "random_regress_s%d", run_seed) == 1 && run_seed >= 1) begin
      test_started = 1'b1;
      test_random_regress(run_seed);
      test_returned = 1'b1;
    end
  end
`undef LMG_TEST_PROCESS

endmodule
