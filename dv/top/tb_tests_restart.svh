// Repeated training restarts within one round trip

  localparam int RestartPort = 1;
  localparam int RestartDelay = 100;
  localparam int RestartWireTrip = 2 * (RestartDelay + 1);
  localparam int RestartExitWords = 8 + 32;

  // Training words on the transmit lanes of the port under test, as the peer will see them
  typedef enum int {
    TxIdle,
    TxTs1,
    TxTs2,
    TxFlit
  } restart_tx_e;

  bit restart_watch;
  restart_tx_e restart_kind[NumTiles];
  logic [7:0] restart_flags[NumTiles];
  logic [3:0] restart_count[NumTiles];
  longint restart_stamps[NumTiles][$];
  restart_tx_e restart_sent[NumTiles][longint];
  logic [7:0] restart_sent_flags[NumTiles][longint];

  // Restart count of the sender, byte 19 bits 3:0
  function automatic logic [3:0] restart_tag(logic [LaneBits-1:0] word);
    return word[155:152];
  endfunction

  /* verilator lint_off BLKSEQ */  // read by the test tasks
  always @(posedge clk) begin : restart_monitor
    if (tb_ready && restart_watch) begin
      for (int t = 0; t < NumTiles; t++) begin
        logic [LaneBits-1:0] word;
        restart_tx_e kind;
        logic [7:0] flags;
        word = tx_lane_data[t][RestartPort][0];
        flags = word[151:144];
        if (tx_lane_valid[t][RestartPort][0] !== 1'b1) kind = TxIdle;
        else if (word[63:0] == TrainingPattern && word[127:64] == TrainingPattern) kind = flags[0] ? TxTs2 : TxTs1;
        else kind = TxFlit;

        // A restart is TS1 after anything else, or TS1 with a new restart tag
        if (kind == TxTs1 && (restart_kind[t] != TxTs1 || restart_tag(word) != restart_count[t])) begin
          restart_stamps[t].push_back(cycle);
          lmg_tb_log::info($sformatf("restart_burst: tile %s port %0d restart at cycle %0d, flags %02h, count %0d after %s",
                                     tile_name(t), RestartPort, cycle, flags, restart_tag(word), restart_kind[t].name()));
        end
        if (kind == TxTs2 && restart_kind[t] != TxTs2) begin
          lmg_tb_log::info($sformatf("restart_burst: tile %s port %0d TS2 from cycle %0d, flags %02h",
                                     tile_name(t), RestartPort, cycle, flags));
        end
        restart_sent[t][cycle] = kind;
        restart_sent_flags[t][cycle] = flags;
        restart_kind[t] = kind;
        if (kind != TxIdle) restart_flags[t] = flags;
        if (kind == TxTs1 || kind == TxTs2) restart_count[t] = restart_tag(word);
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  task automatic restart_watch_start();
    for (int t = 0; t < NumTiles; t++) begin
      restart_stamps[t].delete();
      restart_sent[t].delete();
      restart_sent_flags[t].delete();
      restart_kind[t] = TxFlit;
      restart_flags[t] = '0;
      restart_count[t] = '0;
    end
    restart_watch = 1'b1;
  endtask

  function automatic logic [31:0] restart_ctrl(bit engine, bit enable);
    return (engine ? CtrlEngine : 32'h0) | (enable ? CtrlEnable : 32'h0);
  endfunction

  // Read STATUS of the port on both tiles until both are active. Every read that shows a port
  // active must show the peer's latest engine mode and security flag.
  task automatic restart_wait_active(string what, bit engine[NumTiles], logic [31:0] peer_sec[NumTiles], int timeout);
    longint start;
    logic [31:0] status[NumTiles];
    bit seen[NumTiles];
    start = cycle;
    seen = '{1'b0, 1'b0};
    forever begin
      for (int t = 0; t < NumTiles; t++) begin
        reg_read(t, port_reg(RestartPort, RegStatus), status[t]);
        if (status[t][2:0] == 3'(LinkActive)) begin
          if (!seen[t]) begin
            lmg_tb_log::info($sformatf("%s: tile %s port %0d active %0d cycles into the wait, STATUS %08h",
                                       what, tile_name(t), RestartPort, cycle - start, status[t]));
          end
          seen[t] = 1'b1;
          if (status[t][5] != engine[1-t] || status[t][6] != peer_sec[t][0]) begin
            lmg_tb_log::fail($sformatf("%s: tile %s port %0d active with STATUS %08h, peer engine mode %0d and security %0d expected",
                                       what, tile_name(t), RestartPort, status[t], engine[1-t], peer_sec[t][0]));
          end
        end
      end
      if (status[TileA][2:0] == 3'(LinkActive) && status[TileB][2:0] == 3'(LinkActive)) break;
      if (cycle - start > longint'(timeout)) begin
        lmg_tb_log::fail($sformatf("%s: port %0d not active on both tiles %0d cycles after the restarts, STATUS %08h and %08h",
                                   what, RestartPort, timeout, status[TileA], status[TileB]));
      end
      wait_cycles(40);
    end
  endtask

  // Tile x restarts the port once from active and then `count` times more in a burst, with a
  // new engine mode before each restart. The peer changes its own engine mode while it sends
  // TS2, in parallel with the last disable of x, so that its TS2 words with the old flags are
  // still in the channel after the last restart.
  task automatic restart_burst(string what, int x, int count, bit x_first, bit y_final, inout bit engine[NumTiles],
                               input logic [31:0] peer_sec[NumTiles]);
    int y;
    bit mode;
    bit y_old;
    longint start;
    longint first;
    longint last;
    longint flag_cycle;
    longint c;
    longint stale_words;
    longint old_flag_words;
    logic [31:0] retrains[NumTiles];
    logic [31:0] retrains_after[NumTiles];
    y = 1 - x;
    y_old = engine[y];
    mode = x_first;
    lmg_tb_log::info($sformatf("%s: tile %s port %0d restarts %0d times after a first retrain, channel delay %0d cycles",
                               what, tile_name(x), RestartPort, count, RestartDelay));
    restart_watch_start();

    // Retrain x from active
    reg_write(x, port_reg(RestartPort, RegPortCtrl), restart_ctrl(mode, 1'b1) | CtrlRetrain);
    engine[x] = mode;
    start = cycle;
    while (restart_stamps[x].size() == 0 || restart_kind[y] != TxTs2) begin
      if (cycle - start > 4 * RestartWireTrip) lmg_tb_log::fail($sformatf("%s: the peer never sent TS2 after the first retrain", what));
      wait_cycles(1);
    end

    // Restart x in a burst with a new mode each time; the peer changes mode before the last one
    for (int k = 1; k <= count; k++) begin
      mode = !mode;
      if (k == count) begin
        fork
          reg_write(x, port_reg(RestartPort, RegPortCtrl), restart_ctrl(mode, 1'b0));
          reg_write(y, port_reg(RestartPort, RegPortCtrl), restart_ctrl(y_final, 1'b1));
        join
      end else begin
        reg_write(x, port_reg(RestartPort, RegPortCtrl), restart_ctrl(mode, 1'b0));
      end
      reg_write(x, port_reg(RestartPort, RegPortCtrl), restart_ctrl(mode, 1'b1));
    end
    engine[x] = mode;
    engine[y] = y_final;
    wait_cycles(8);
    restart_watch = 1'b0;

    // The burst must lie within one round trip, with the peer's stale TS2 still in the channel
    if (restart_stamps[x].size() != count + 1) begin
      lmg_tb_log::fail($sformatf("%s: %0d restarts seen on tile %s, expected %0d", what, restart_stamps[x].size(), tile_name(x),
                                 count + 1));
    end
    first = restart_stamps[x][1];
    last = restart_stamps[x][count];
    flag_cycle = -1;
    stale_words = 0;
    old_flag_words = 0;
    if (restart_sent[y].first(c) != 0) begin
      do begin
        if (flag_cycle < 0 && restart_sent[y][c] inside {TxTs1, TxTs2} && restart_sent_flags[y][c][4] == y_final &&
            y_final != y_old) begin
          flag_cycle = c;
        end
        if (c >= last - longint'(RestartDelay) && c < last && restart_sent[y][c] == TxTs2) begin
          stale_words++;
          if (restart_sent_flags[y][c][4] == y_old) old_flag_words++;
        end
      end while (restart_sent[y].next(c) != 0);
    end
    begin
      string stamps;
      stamps = "";
      foreach (restart_stamps[x][i]) stamps = {stamps, $sformatf(" %0d", restart_stamps[x][i])};
      lmg_tb_log::info($sformatf("%s: restarts of tile %s at cycles%s, burst of %0d over %0d cycles, wire round trip %0d",
                                 what, tile_name(x), stamps, count, last - first, RestartWireTrip));
    end
    lmg_tb_log::info($sformatf("%s: peer mode %0d on the wire from cycle %0d, %0d peer TS2 words sent before the last restart reach it after, %0d of them with the old mode",
                               what, y_final, flag_cycle, stale_words, old_flag_words));
    if (last - first >= longint'(RestartWireTrip)) lmg_tb_log::fail($sformatf("%s: restarts not within one round trip", what));
    if (y_final != y_old && (flag_cycle < 0 || flag_cycle >= last)) lmg_tb_log::fail($sformatf("%s: peer mode change not sent before the last restart", what));
    if (stale_words < longint'(RestartExitWords) ||
        (y_final != y_old && old_flag_words < longint'(RestartExitWords))) begin
      lmg_tb_log::fail($sformatf("%s: fewer than %0d stale peer TS2 words in the channel after the last restart", what, RestartExitWords));
    end

    // Both ends active with each other's latest flags, and they stay up under traffic
    restart_wait_active(what, engine, peer_sec, 40000);
    for (int t = 0; t < NumTiles; t++) read_counter(t, RestartPort, CntRetrain, retrains[t]);
    if (engine[TileB]) begin
      lmg_red_ctx_cfg list[$];
      logic [31:0] discards;
      configure_traffic(TileA, RestartPort, 80, 4'b1011, 1, 32);
      configure_traffic(TileB, RestartPort, 80, 4'b1111, 1, 32);
      red_contexts(2, 2, 2, 4, 8, -1, -1, 4'b0011, list);
      red_program(list, 4'b0011);
      begin
        lmg_msg m;
        m = src[TileA][RestartPort].data_message(VcReduction, 3);
        m.kind = MsgDiscard;
        src[TileA][RestartPort].queue_message(m);
      end
      wait_drain(100000);
      read_counter(TileB, RestartPort, CntVc2Discard, discards);
      if (discards != 1) lmg_tb_log::fail($sformatf("%s: vc2_discard %0d at B port %0d, expected 1", what, discards, RestartPort));
      red_check_counters(total_chunks(list), 1);
      lmg_tb_log::info($sformatf("%s: B port %0d in engine mode took %0d contributions and discarded one other VC 2 message",
                                 what, RestartPort, accel[RestartPort].sent));
    end else begin
      logic [31:0] delivered_before;
      logic [31:0] discards;
      configure_traffic(TileA, RestartPort, 80, 4'b1111, 1, 32);
      configure_traffic(TileB, RestartPort, 80, 4'b1111, 1, 32);
      delivered_before = 32'(sb.granules[sb.stream(TileB, RestartPort, int'(VcReduction))]);
      wait_drain(100000);
      if (32'(sb.granules[sb.stream(TileB, RestartPort, int'(VcReduction))]) == delivered_before) begin
        lmg_tb_log::fail($sformatf("%s: no VC 2 message reached m_axis of B port %0d in link mode", what, RestartPort));
      end
      read_counter(TileB, RestartPort, CntVc2Discard, discards);
      if (discards != 1) lmg_tb_log::fail($sformatf("%s: vc2_discard %0d at B port %0d in link mode, expected it unchanged at 1", what, discards, RestartPort));
    end
    for (int t = 0; t < NumTiles; t++) begin
      read_counter(t, RestartPort, CntRetrain, retrains_after[t]);
      if (retrains_after[t] != retrains[t]) begin
        lmg_tb_log::fail($sformatf("%s: tile %s port %0d retrained %0d times after both ends were active", what, tile_name(t),
                                   RestartPort, retrains_after[t] - retrains[t]));
      end
    end
    restart_wait_active(what, engine, peer_sec, 0);
    lmg_tb_log::info($sformatf("%s: traffic on every VC passed, A sees peer mode %0d and B sees %0d", what, engine[TileB],
                               engine[TileA]));
  endtask

  // Restarts of one port faster than the link's round trip: two on B, then three on A
  task automatic test_restart_burst();
    bit engine[NumTiles];
    logic [31:0] peer_sec[NumTiles];
    logic [31:0] value;
    set_channels(RestartDelay, 0, 1'b0);
    reset_all();
    reg_read(TileB, RegBuild, value);
    if (!value[0]) lmg_tb_log::fail("restart_burst: reduction engine not in this build (BUILD bit 0 is 0)");
    peer_sec[TileA] = value >> 1;
    reg_read(TileA, RegBuild, value);
    peer_sec[TileB] = value >> 1;

    // B port 0 takes contributions; A port 1 starts in engine mode and B port 1 in link mode
    for (int p = 2; p < NumPorts; p++) begin
      reg_write(TileA, port_reg(p, RegPortCtrl), '0);
      reg_write(TileB, port_reg(p, RegPortCtrl), '0);
    end
    reg_write(TileB, port_reg(0, RegPortCtrl), CtrlEngine);
    reg_write(TileB, port_reg(0, RegPortCtrl), CtrlEngine | CtrlEnable);
    reg_write(TileA, port_reg(RestartPort, RegPortCtrl), CtrlEngine);
    reg_write(TileA, port_reg(RestartPort, RegPortCtrl), CtrlEngine | CtrlEnable);
    engine[TileA] = 1'b1;
    engine[TileB] = 1'b0;
    wait_links(4'b0011, 40000);
    restart_wait_active("restart_burst bring-up", engine, peer_sec, 0);
    for (int p = 0; p < 2; p++) begin
      accel[p].clear();
      src[TileA][p].accel = accel[p];
      sb.accel[p] = accel[p];
    end

    // Two restarts of B ending in engine mode, A changes to link mode
    restart_burst("restart_burst two", TileB, 2, 1'b1, 1'b0, engine, peer_sec);

    // Three restarts of A ending in link mode, B changes to link mode
    restart_burst("restart_burst three", TileA, 3, 1'b1, 1'b0, engine, peer_sec);
    finish_test();
  endtask
