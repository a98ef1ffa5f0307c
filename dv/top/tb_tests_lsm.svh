// Link management tests: training time-out and retrain triggers

  localparam logic [31:0] IrqTrainingTimeout = 32'(1) << int'(CntTrainingTimeout);

  // Snapshot of one counter on every port of both tiles
  typedef logic [31:0] lsm_counts_t[NumTiles][NumPorts];

  task automatic lsm_snapshot(lmg_counter_e c, output lsm_counts_t counts);
    for (int t = 0; t < NumTiles; t++) for (int p = 0; p < NumPorts; p++) read_counter(t, p, c, counts[t][p]);
  endtask

  // Expect each port's counter to have moved by want[t][p] since the snapshot, -1 for at least one
  task automatic lsm_expect_delta(string what, lmg_counter_e c, lsm_counts_t base, int want[NumTiles][NumPorts]);
    lsm_counts_t now;
    lsm_snapshot(c, now);
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        int delta;
        delta = int'(now[t][p] - base[t][p]);
        if ((want[t][p] >= 0 && delta != want[t][p]) || (want[t][p] < 0 && delta < 1)) begin
          lmg_tb_log::fail($sformatf("%s: tile %s port %0d %s moved by %0d, expected %0s", what, tile_name(t), p,
                                     c.name(), delta, want[t][p] < 0 ? "at least 1" : $sformatf("%0d", want[t][p])));
        end
      end
    end
  endtask

  // Retrains expected on one port of each tile, none elsewhere
  function automatic void lsm_want(int port, int on_a, int on_b, output int want[NumTiles][NumPorts]);
    foreach (want[t, p]) want[t][p] = 0;
    want[TileA][port] = on_a;
    want[TileB][port] = on_b;
  endfunction

  task automatic lsm_errors(int t, int p, output longint total);
    logic [31:0] crc;
    logic [31:0] fec;
    read_counter(t, p, CntCrcError, crc);
    read_counter(t, p, CntFecUncorrectable, fec);
    total = longint'(crc) + longint'(fec);
  endtask

  task automatic lsm_wait_retrain(string what, int t, int p, logic [31:0] base, int timeout);
    logic [31:0] now;
    longint start;
    start = cycle;
    forever begin
      read_counter(t, p, CntRetrain, now);
      if (now != base) break;
      if (cycle - start > longint'(timeout)) lmg_tb_log::fail($sformatf("%s: no retrain on tile %s port %0d in %0d cycles",
                                                                       what, tile_name(t), p, timeout));
      wait_cycles(50);
    end
    lmg_tb_log::info($sformatf("%s: tile %s port %0d retrained after %0d cycles", what, tile_name(t), p, cycle - start));
  endtask

  task automatic lsm_wait_cut(int t, int p, int timeout);
    longint start;
    start = cycle;
    while (!chan[t][p].cut_done()) begin
      if (cycle - start > longint'(timeout)) lmg_tb_log::fail("cut did not end");
      wait_cycles(16);
    end
  endtask

  // Traffic on every port both ways, long enough to outlast the phases of a test
  task automatic lsm_traffic(int messages);
    traffic_all(messages, '1, 1, 32);
    for (int t = 0; t < NumTiles; t++) for (int p = 0; p < NumPorts; p++) src[t][p].gen_depth = 2;
  endtask

  // Port 3 of B has no peer. Its training times out, software masks it, collectives complete.
  task automatic test_lsm_train_timeout();
    lmg_red_ctx_cfg list[$];
    logic [31:0] value;
    logic [31:0] results_then;
    longint start;
    int period;
    period = 8192;
    set_channels(16, 0, 1'b0);
    chan[TileA][3].silent = 1'b1;
    chan[TileB][3].silent = 1'b1;
    reset_all();
    reg_read(TileB, RegBuild, value);
    if (!value[0]) lmg_tb_log::fail("reduction engine not in this build (BUILD bit 0 is 0)");
    for (int p = 0; p < NumPorts; p++) begin
      reg_write(TileB, port_reg(p, RegPortCtrl), CtrlEngine);
      reg_write(TileB, port_reg(p, RegPortCtrl), CtrlEngine | CtrlEnable);
    end
    reg_write(TileB, port_reg(3, RegTraining), 32'(period));
    reg_write(TileB, port_reg(3, RegIrqEnable), IrqTrainingTimeout);
    start = cycle;
    wait_links(4'b0111, 40000);
    for (int p = 0; p < NumPorts; p++) begin
      accel[p].clear();
      src[TileA][p].accel = accel[p];
      sb.accel[p] = accel[p];
    end

    // Results go to all four ports, so the engine stalls on port 3's queue
    red_contexts(12, 2, 3, 8, 40, -1, -1, 4'b0111, list);
    red_program(list, 4'b1111);
    lmg_tb_log::info("lsm_train_timeout: port 3 of B has no peer and is in PORT_MASK, waiting for the interrupt");
    while (irq[TileB] !== 1'b1) begin
      if (cycle - start > longint'(3 * period)) lmg_tb_log::fail("lsm_train_timeout: no interrupt from the training time-out");
      wait_cycles(16);
    end
    lmg_tb_log::info($sformatf("lsm_train_timeout: interrupt after %0d cycles", cycle - start));

    // Find the cause the way software does
    reg_read(TileB, RegIrqSummary, value);
    if (value[5:0] != 6'b00_1000) lmg_tb_log::fail($sformatf("lsm_train_timeout: IRQ_SUMMARY %08h, expected port 3 only", value));
    reg_read(TileB, port_reg(3, RegIrqStatus), value);
    if (!value[CntTrainingTimeout]) lmg_tb_log::fail($sformatf("lsm_train_timeout: port 3 IRQ_STATUS %08h lacks the time-out", value));
    read_counter(TileB, 3, CntTrainingTimeout, value);
    if (value == 0) lmg_tb_log::fail("lsm_train_timeout: training_timeout counter is zero");
    reg_read(TileB, port_reg(3, RegStatus), value);
    if (!value[4] || value[2:0] != 3'(LinkTraining)) begin
      lmg_tb_log::fail($sformatf("lsm_train_timeout: port 3 STATUS %08h, expected training with training failed", value));
    end

    // The engine must come to a stall on the port with work outstanding
    for (int i = 0; i <= 20; i++) begin
      logic [31:0] results_now;
      reg_read(TileB, RedBase + RegRedResults, results_then);
      wait_cycles(1000);
      reg_read(TileB, RedBase + RegRedResults, results_now);
      if (results_now == results_then) break;
      if (i == 20) lmg_tb_log::fail("lsm_train_timeout: the engine never stalled on port 3");
    end
    if (red.outstanding() == 0) lmg_tb_log::fail("lsm_train_timeout: no collective was waiting at the stall");
    lmg_tb_log::info($sformatf("lsm_train_timeout: engine stalled after %0d results, %0d owed; masking port 3",
                               results_then, red.outstanding()));

    // Mask the port and clear the interrupt
    reg_write(TileB, RedBase + RegRedPortMask, 32'h7);
    red.port_mask = 4'b0111;
    reg_write(TileB, port_reg(3, RegIrqStatus), IrqTrainingTimeout);
    wait_drain(200000);
    red_check_counters(total_chunks(list));

    // The port keeps retrying and counts the next time-out
    forever begin
      read_counter(TileB, 3, CntTrainingTimeout, value);
      if (value >= 2) break;
      if (cycle - start > longint'(3 * period)) lmg_tb_log::fail("lsm_train_timeout: no second time-out");
      wait_cycles(200);
    end
    reg_read(TileB, port_reg(3, RegIrqStatus), value);
    if (!value[CntTrainingTimeout]) lmg_tb_log::fail("lsm_train_timeout: second time-out did not set IRQ_STATUS");
    read_counter(TileB, 3, CntRetrain, value);
    if (value != 0) lmg_tb_log::fail("lsm_train_timeout: a time-out in training counted as a retrain");
    lmg_tb_log::info($sformatf("lsm_train_timeout: second time-out on B port 3 after %0d cycles", cycle - start));
    finish_test();
  endtask

  // Error-rate window of 256 flits with a threshold of 8: 8 errors in every window never
  // retrain, 9 do
  task automatic test_lsm_error_window();
    lsm_counts_t base;
    int want[NumTiles][NumPorts];
    longint errors_before;
    longint errors_after;
    longint destroyed_before;
    set_channels(16, 0, 1'b0);
    bring_up(1'b0);
    reg_write(TileB, port_reg(0, RegErrorWindow), (32'd8 << 16) | 32'd8);
    lsm_traffic(400);
    wait_cycles(500);

    lmg_tb_log::info("lsm_error_window: 8 flits in every 256 destroyed on A->B port 0, 16 windows");
    lsm_snapshot(CntRetrain, base);
    lsm_errors(TileB, 0, errors_before);
    destroyed_before = chan[TileA][0].pattern_destroyed;
    chan[TileA][0].pattern_period = 256;
    chan[TileA][0].pattern_count = 8;
    wait_cycles(16 * 256 * 2);
    chan[TileA][0].pattern_period = 0;
    wait_cycles(100);
    lsm_errors(TileB, 0, errors_after);
    lmg_tb_log::info($sformatf("lsm_error_window: %0d flits destroyed, %0d counted bad at B",
                               chan[TileA][0].pattern_destroyed - destroyed_before, errors_after - errors_before));
    if (errors_after - errors_before != chan[TileA][0].pattern_destroyed - destroyed_before ||
        errors_after - errors_before < 16 * 8 - 1) begin
      lmg_tb_log::fail("lsm_error_window: the destroyed flits were not all counted");
    end
    lsm_want(0, 0, 0, want);
    lsm_expect_delta("lsm_error_window below the threshold", CntRetrain, base, want);

    lmg_tb_log::info("lsm_error_window: 9 flits in every 256 destroyed");
    chan[TileA][0].pattern_index = 0;
    chan[TileA][0].pattern_count = 9;
    chan[TileA][0].pattern_period = 256;
    lsm_wait_retrain("lsm_error_window above the threshold", TileB, 0, base[TileB][0], 4 * 512);
    chan[TileA][0].pattern_period = 0;
    wait_links('1, 40000);
    lsm_want(0, 1, 1, want);
    lsm_expect_delta("lsm_error_window above the threshold", CntRetrain, base, want);
    wait_drain(200000);
    finish_test();
  endtask

  // A run of LOCK_LOSS - 1 destroyed flits keeps the link, a run of LOCK_LOSS retrains it
  task automatic test_lsm_lock_loss();
    lsm_counts_t base;
    int want[NumTiles][NumPorts];
    longint errors_before;
    longint errors_after;
    logic [31:0] run;
    set_channels(16, 0, 1'b0);
    bring_up(1'b0);
    reg_read(TileB, port_reg(1, RegLockLoss), run);
    run &= 32'hFF;
    lsm_traffic(300);
    wait_cycles(1000);

    lmg_tb_log::info($sformatf("lsm_lock_loss: %0d consecutive flits destroyed on A->B port 1", run - 1));
    lsm_snapshot(CntRetrain, base);
    lsm_errors(TileB, 1, errors_before);
    chan[TileA][1].destroy_left = int'(run) - 1;
    wait_cycles(2000);
    lsm_errors(TileB, 1, errors_after);
    if (chan[TileA][1].destroy_left != 0 || errors_after - errors_before != longint'(run) - 1) begin
      lmg_tb_log::fail($sformatf("lsm_lock_loss: %0d bad flits counted, expected %0d", errors_after - errors_before, run - 1));
    end
    lsm_want(1, 0, 0, want);
    lsm_expect_delta("lsm_lock_loss below the run", CntRetrain, base, want);

    lmg_tb_log::info($sformatf("lsm_lock_loss: %0d consecutive flits destroyed", run));
    chan[TileA][1].destroy_left = int'(run);
    lsm_wait_retrain("lsm_lock_loss", TileB, 1, base[TileB][1], 2000);
    wait_links('1, 40000);
    lsm_want(1, 1, 1, want);
    lsm_expect_delta("lsm_lock_loss at the run", CntRetrain, base, want);
    wait_drain(200000);
    finish_test();
  endtask

  // No flit at all for just under and just over the 4,096-cycle heartbeat. The replay progress
  // limit of the sender is raised so that only the heartbeat can act.
  task automatic test_lsm_heartbeat();
    lsm_counts_t base;
    int want[NumTiles][NumPorts];
    logic [31:0] period;
    longint cut_before;
    int below;
    int above;
    set_channels(16, 0, 1'b0);
    bring_up(1'b0);
    reg_read(TileB, port_reg(2, RegHeartbeat), period);
    period &= 32'h000F_FFFF;
    reg_write(TileA, port_reg(2, RegReplay), (32'd255 << 16) | 32'd256);
    lsm_traffic(300);
    wait_cycles(1000);

    // A cut of n flits leaves 2n + 1 cycles without a good flit at the receiver
    below = int'(period) / 2 - 20;
    above = int'(period) / 2 + 20;
    lmg_tb_log::info($sformatf("lsm_heartbeat: %0d flits cut on A->B port 2, heartbeat %0d cycles", below, period));
    lsm_snapshot(CntRetrain, base);
    cut_before = chan[TileA][2].flits_cut;
    chan[TileA][2].cut_flits = below;
    lsm_wait_cut(TileA, 2, 3 * int'(period));
    wait_cycles(500);
    if (chan[TileA][2].flits_cut - cut_before != longint'(below)) lmg_tb_log::fail("lsm_heartbeat: cut shorter than asked");
    lsm_want(2, 0, 0, want);
    lsm_expect_delta("lsm_heartbeat below the period", CntRetrain, base, want);

    lmg_tb_log::info($sformatf("lsm_heartbeat: %0d flits cut", above));
    lsm_snapshot(CntRetrain, base);
    cut_before = chan[TileA][2].flits_cut;
    chan[TileA][2].cut_flits = above;
    lsm_wait_retrain("lsm_heartbeat", TileB, 2, base[TileB][2], 3 * int'(period));
    wait_links('1, 40000);
    lmg_tb_log::info($sformatf("lsm_heartbeat: %0d flits cut", chan[TileA][2].flits_cut - cut_before));
    if (chan[TileA][2].flits_cut - cut_before < longint'(period) / 2 - 1) lmg_tb_log::fail("lsm_heartbeat: retrain before the heartbeat period");
    lsm_want(2, 1, 1, want);
    lsm_expect_delta("lsm_heartbeat above the period", CntRetrain, base, want);
    wait_drain(200000);
    finish_test();
  endtask

  // B->A port 3 is cut while A sends, so A's replay timer expires without ACK progress until
  // its limit retrains the link. A's heartbeat is off so that only the replay limit can act.
  task automatic test_lsm_replay_limit();
    lsm_counts_t base;
    lsm_counts_t expiries_before;
    lsm_counts_t expiries_after;
    int want[NumTiles][NumPorts];
    longint cut_before;
    logic [31:0] limit;
    set_channels(16, 0, 1'b0);
    bring_up(1'b0);
    reg_read(TileA, port_reg(3, RegReplay), limit);
    limit = (limit >> 16) & 32'hFF;
    reg_write(TileA, port_reg(3, RegHeartbeat), 0);
    configure_traffic(TileA, 3, 600, '1, 16, 32);
    wait_cycles(1000);

    lmg_tb_log::info($sformatf("lsm_replay_limit: B->A port 3 cut, replay limit %0d", limit));
    lsm_snapshot(CntRetrain, base);
    lsm_snapshot(CntTimerExpiry, expiries_before);
    cut_before = chan[TileB][3].flits_cut;
    chan[TileB][3].cut_flits = 8000;
    lsm_wait_retrain("lsm_replay_limit", TileA, 3, base[TileA][3], 20000);
    wait_links('1, 40000);
    lmg_tb_log::info($sformatf("lsm_replay_limit: %0d flits cut until the retrain ended the cut", chan[TileB][3].flits_cut - cut_before));
    if (chan[TileB][3].flits_cut - cut_before >= 8000) lmg_tb_log::fail("lsm_replay_limit: the cut ran out before the retrain");
    lsm_want(3, 1, 1, want);
    lsm_expect_delta("lsm_replay_limit", CntRetrain, base, want);
    lsm_snapshot(CntTimerExpiry, expiries_after);
    lmg_tb_log::info($sformatf("lsm_replay_limit: %0d timer expiries on A port 3 before the retrain",
                               expiries_after[TileA][3] - expiries_before[TileA][3]));
    if (expiries_after[TileA][3] - expiries_before[TileA][3] < limit) lmg_tb_log::fail("lsm_replay_limit: retrain before the expiry limit");
    wait_drain(200000);
    finish_test();
  endtask

  // Software retrain on A port 1 retrains both ends. B port 2 restarts training (disable,
  // enable), so A port 2 retrains on the peer's TS1 long before its heartbeat.
  task automatic test_lsm_sw_peer();
    lsm_counts_t base;
    int want[NumTiles][NumPorts];
    set_channels(16, 2, 1'b0);
    bring_up(1'b0);
    lsm_traffic(200);
    wait_cycles(1000);

    lmg_tb_log::info("lsm_sw_peer: software retrain on A port 1");
    lsm_snapshot(CntRetrain, base);
    reg_write(TileA, port_reg(1, RegPortCtrl), CtrlEnable | CtrlRetrain);
    lsm_wait_retrain("lsm_sw_peer software", TileA, 1, base[TileA][1], 200);
    wait_links('1, 40000);
    lsm_want(1, 1, 1, want);
    lsm_expect_delta("lsm_sw_peer software", CntRetrain, base, want);

    lmg_tb_log::info("lsm_sw_peer: B port 2 disabled for 200 cycles, then trains again");
    lsm_snapshot(CntRetrain, base);
    reg_write(TileB, port_reg(2, RegPortCtrl), 0);
    wait_cycles(200);
    reg_write(TileB, port_reg(2, RegPortCtrl), CtrlEnable);
    lsm_wait_retrain("lsm_sw_peer peer restart", TileA, 2, base[TileA][2], 1000);
    wait_links('1, 40000);
    lsm_want(2, 1, 0, want);
    lsm_expect_delta("lsm_sw_peer peer restart", CntRetrain, base, want);
    wait_drain(200000);
    finish_test();
  endtask

  // Every flit from B to A port 2 is destroyed while training words pass, so A trains and waits
  // in resync. With A's other triggers off, only its training timer can end the stay, first with
  // the heartbeat off and then with a heartbeat twice the training period. A keeps flits
  // unacknowledged through the stay with a short replay period, and its replay timer must not
  // expire in retrain or resync.
  task automatic test_lsm_resync_timeout();
    lsm_counts_t retrain_base;
    lsm_counts_t timeout_base;
    lsm_counts_t lost_base;
    int want[NumTiles][NumPorts];
    logic [31:0] value;
    logic [31:0] expiry_base;
    logic [31:0] expiry_entry;
    logic [31:0] expiry_exit;
    logic [31:0] replay_entry;
    logic [31:0] replay_exit;
    logic [31:0] gbn_entry;
    logic [31:0] gbn_exit;
    longint errors_before;
    longint errors_after;
    longint blocked_before;
    longint stays_before;
    longint start;
    longint entered;
    longint stay;
    longint last_read;
    int status_reads;
    int period;
    int heartbeat;
    int replay_period;
    int port;
    period = 8192;
    replay_period = 512;
    port = 2;
    set_channels(16, 0, 1'b0);
    bring_up(1'b0);

    // Leave the training timer as the only way out of resync on A port 2
    reg_write(TileA, port_reg(port, RegTraining), 32'(period));
    reg_write(TileA, port_reg(port, RegLockLoss), 0);
    reg_write(TileA, port_reg(port, RegErrorWindow), (32'hFFFF << 16) | 32'd12);
    reg_write(TileA, port_reg(port, RegReplay), (32'd255 << 16) | 32'hFFFF);
    reg_write(TileB, port_reg(port, RegReplay), (32'd255 << 16) | 32'hFFFF);
    reg_write(TileA, port_reg(port, RegIrqEnable), IrqTrainingTimeout);

    // Run the stay with the heartbeat off, then with a heartbeat twice the training period
    for (int phase = 0; phase < 2; phase++) begin
      heartbeat = phase == 0 ? 0 : 2 * period;
      reg_write(TileA, port_reg(port, RegHeartbeat), 32'(heartbeat));
      reg_expect(TileA, port_reg(port, RegIrqStatus), 0, IrqTrainingTimeout);
      if (irq[TileA] !== 1'b0) lmg_tb_log::fail("lsm_resync_timeout: A's interrupt is not low before the block");
      lsm_traffic(400);
      wait_cycles(1000);

      // Give A a replay period far shorter than the stay
      reg_write(TileA, port_reg(port, RegReplay), (32'd255 << 16) | 32'(replay_period));

      // Block the flits to A and retrain it
      lmg_tb_log::info($sformatf("lsm_resync_timeout: flits from B to A port %0d destroyed, TRAINING %0d, HEARTBEAT %0d, REPLAY period %0d, software retrain of A",
                                 port, period, heartbeat, replay_period));
      lsm_snapshot(CntRetrain, retrain_base);
      lsm_snapshot(CntTrainingTimeout, timeout_base);
      lsm_snapshot(CntLostMessage, lost_base);
      stays_before = resync_stays[TileA][port];
      blocked_before = chan[TileB][port].blocked_words;

      // Start traffic from A just before the block, so that flits stay unacknowledged
      configure_traffic(TileA, port, 100, '1, 16, 32);
      wait_cycles(60);
      lmg_tb_log::info($sformatf("lsm_resync_timeout: A port %0d has %0d flits unacknowledged, %0d messages queued and %0d to generate at the block",
                                 port, int'(probe_unacked[TileA][port]), src[TileA][port].queued(),
                                 src[TileA][port].gen_remaining));
      chan[TileB][port].block_flits = 1'b1;
      reg_write(TileA, port_reg(port, RegPortCtrl), CtrlEnable | CtrlRetrain);
      read_counter(TileA, port, CntTimerExpiry, expiry_base);
      lmg_tb_log::info($sformatf("lsm_resync_timeout: A port %0d has %0d flits unacknowledged at the retrain request",
                                 port, int'(probe_unacked[TileA][port])));

      // Wait for A to finish training and enter resync
      start = cycle;
      while (resync_stays[TileA][port] == stays_before) begin
        if (cycle - start > 40000) lmg_tb_log::fail("lsm_resync_timeout: A never entered resync after the retrain");
        wait_cycles(1);
      end
      entered = resync_entered[TileA][port];
      lsm_errors(TileA, port, errors_before);
      reg_read(TileA, port_reg(port, RegStatus), value);
      if (value[2:0] != 3'(LinkResync) || resync_left[TileA][port] > entered) begin
        lmg_tb_log::fail($sformatf("lsm_resync_timeout: A STATUS %08h after entering resync, expected resync", value));
      end
      lmg_tb_log::info($sformatf("lsm_resync_timeout: A in resync from cycle %0d, STATUS %08h, %0d flits unacknowledged",
                                 entered, value, resync_unacked[TileA][port]));
      if (resync_unacked[TileA][port] == 0) lmg_tb_log::fail("lsm_resync_timeout: A entered resync with no flit unacknowledged");

      // The replay timer is held in retrain and resync, so no expiry since the block
      read_counter(TileA, port, CntTimerExpiry, expiry_entry);
      read_counter(TileA, port, CntReplay, replay_entry);
      read_counter(TileA, port, CntGoBackN, gbn_entry);
      if (expiry_entry != expiry_base) begin
        lmg_tb_log::fail($sformatf("lsm_resync_timeout: %0d replay timer expiries between the retrain request and resync, expected 0",
                                   expiry_entry - expiry_base));
      end

      // Stay in resync for the period, with STATUS showing it and the interrupt low
      status_reads = 0;
      last_read = cycle;
      while (resync_left[TileA][port] <= entered) begin
        if (cycle - entered < longint'(period) - 4 && irq[TileA] === 1'b1) begin
          lmg_tb_log::fail($sformatf("lsm_resync_timeout: interrupt %0d cycles into resync", cycle - entered));
        end
        if (cycle - entered > longint'(period) + 2000) begin
          lmg_tb_log::fail($sformatf("lsm_resync_timeout: A still in resync %0d cycles after entering it", cycle - entered));
        end
        if (cycle - last_read >= 1000 && cycle - entered < longint'(period) - 300) begin
          reg_read(TileA, port_reg(port, RegStatus), value);
          if (resync_left[TileA][port] <= entered && value[2:0] != 3'(LinkResync)) begin
            lmg_tb_log::fail($sformatf("lsm_resync_timeout: A STATUS %08h during resync", value));
          end
          status_reads++;
          last_read = cycle;
        end
        wait_cycles(1);
      end

      // Hold A in retrain without a peer while its state is read
      chan[TileB][port].silent = 1'b1;
      stay = resync_left[TileA][port] - entered;
      lmg_tb_log::info($sformatf("lsm_resync_timeout: A left resync for state %0d after %0d cycles, STATUS read %0d times during the stay",
                                 resync_next[TileA][port], stay, status_reads));
      if (resync_next[TileA][port] != 3'(LinkRetrain)) lmg_tb_log::fail("lsm_resync_timeout: A did not leave resync for retrain");
      if (stay < longint'(period) - 1 || stay > longint'(period) + 2) begin
        lmg_tb_log::fail($sformatf("lsm_resync_timeout: resync ended after %0d cycles, TRAINING is %0d", stay, period));
      end
      lsm_errors(TileA, port, errors_after);
      if (errors_after == errors_before || chan[TileB][port].blocked_words == blocked_before) begin
        lmg_tb_log::fail("lsm_resync_timeout: no destroyed flit reached A during resync");
      end

      // No expiry, replay or go-back-N pass during the stay, although the flits stayed unacknowledged
      // for many replay periods
      read_counter(TileA, port, CntTimerExpiry, expiry_exit);
      read_counter(TileA, port, CntReplay, replay_exit);
      read_counter(TileA, port, CntGoBackN, gbn_exit);
      lmg_tb_log::info($sformatf("lsm_resync_timeout: timer_expiry %0d -> %0d, replay %0d -> %0d, go_back_n %0d -> %0d over %0d replay periods in resync",
                                 expiry_entry, expiry_exit, replay_entry, replay_exit, gbn_entry, gbn_exit,
                                 stay / longint'(replay_period)));
      if (expiry_exit != expiry_entry || replay_exit != replay_entry || gbn_exit != gbn_entry) begin
        lmg_tb_log::fail("lsm_resync_timeout: replay timer expired or a replay started while A was in resync");
      end
      reg_write(TileA, port_reg(port, RegReplay), (32'd255 << 16) | 32'hFFFF);

      // Time-out seen the way software finds it
      start = cycle;
      while (irq[TileA] !== 1'b1) begin
        if (cycle - start > 100) lmg_tb_log::fail("lsm_resync_timeout: no interrupt from the time-out");
        wait_cycles(1);
      end
      reg_read(TileA, RegIrqSummary, value);
      if (value[5:0] != 6'(1 << port)) lmg_tb_log::fail($sformatf("lsm_resync_timeout: IRQ_SUMMARY %08h, expected port %0d only", value, port));
      reg_read(TileA, port_reg(port, RegIrqStatus), value);
      if (!value[CntTrainingTimeout]) lmg_tb_log::fail($sformatf("lsm_resync_timeout: IRQ_STATUS %08h lacks the time-out", value));
      read_counter(TileA, port, CntTrainingTimeout, value);
      if (value != timeout_base[TileA][port] + 1) begin
        lmg_tb_log::fail($sformatf("lsm_resync_timeout: training_timeout %0d, expected %0d", value, timeout_base[TileA][port] + 1));
      end
      reg_read(TileA, port_reg(port, RegStatus), value);
      if (value[2:0] != 3'(LinkRetrain) || !value[4]) begin
        lmg_tb_log::fail($sformatf("lsm_resync_timeout: A STATUS %08h, expected retrain with training failed", value));
      end
      reg_write(TileA, port_reg(port, RegIrqStatus), IrqTrainingTimeout);
      start = cycle;
      while (irq[TileA] !== 1'b0) begin
        if (cycle - start > 100) lmg_tb_log::fail("lsm_resync_timeout: interrupt still high after IRQ_STATUS was cleared");
        wait_cycles(1);
      end
      lmg_tb_log::info($sformatf("lsm_resync_timeout: time-out reported, STATUS %08h held for %0d cycles", value,
                                 cycle - resync_left[TileA][port]));

      // Let the flits through again; A must come back through resync to active
      chan[TileB][port].silent = 1'b0;
      chan[TileB][port].block_flits = 1'b0;
      wait_links('1, 40000);
      reg_read(TileA, port_reg(port, RegStatus), value);
      if (value[4]) lmg_tb_log::fail($sformatf("lsm_resync_timeout: STATUS %08h still shows training failed", value));
      if (resync_stays[TileA][port] != stays_before + 2 || resync_next[TileA][port] != 3'(LinkActive)) begin
        lmg_tb_log::fail($sformatf("lsm_resync_timeout: %0d resync stays of A, the last ended in state %0d",
                                   resync_stays[TileA][port] - stays_before, resync_next[TileA][port]));
      end
      lsm_want(port, 2, 2, want);
      lsm_expect_delta("lsm_resync_timeout", CntRetrain, retrain_base, want);
      lsm_want(port, 1, 0, want);
      lsm_expect_delta("lsm_resync_timeout", CntTrainingTimeout, timeout_base, want);
      lsm_want(port, 0, 0, want);
      lsm_expect_delta("lsm_resync_timeout", CntLostMessage, lost_base, want);
      wait_drain(200000);
    end
    finish_test();
  endtask
