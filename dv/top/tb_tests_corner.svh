// Corner-case tests of the link and the reduction engine

  // Copies of data sequence seq in a channel log, from entry from on
  function automatic void corner_copies(int t, int p, int from, int seq, ref lmg_flit_rec_t recs[$]);
    recs.delete();
    for (int i = from; i < chan[t][p].log.size(); i++) begin
      if (chan[t][p].log[i].header.data && int'(chan[t][p].log[i].header.seq) == seq) recs.push_back(chan[t][p].log[i]);
    end
  endfunction

  // Good data flits beyond seq that have reached the peer, so held in its reorder buffer
  function automatic int corner_held(int t, int p, int from, int seq);
    bit seen[int];
    for (int i = from; i < chan[t][p].log.size(); i++) begin
      lmg_flit_rec_t rec;
      int distance;
      rec = chan[t][p].log[i];
      distance = (int'(rec.header.seq) - seq) & 1023;
      if (!rec.header.data || rec.destroyed || distance == 0 || distance >= 256) continue;
      if (rec.second_cycle + longint'(chan[t][p].delay) + 40 > cycle) continue;
      seen[int'(rec.header.seq)] = 1'b1;
    end
    return seen.size();
  endfunction

  task automatic corner_expect_counter(int t, int p, lmg_counter_e c, string relation, longint want);
    logic [31:0] value;
    bit ok;
    read_counter(t, p, c, value);
    ok = relation == "==" ? longint'(value) == want : longint'(value) >= want;
    if (!ok) lmg_tb_log::fail($sformatf("%s: tile %s port %0d %s = %0d, expected %s %0d", test_name, tile_name(t), p, c, value,
                                        relation, want));
  endtask

  task automatic corner_no_retrain();
    for (int t = 0; t < NumTiles; t++) for (int p = 0; p < NumPorts; p++) corner_expect_counter(t, p, CntRetrain, "==", 0);
  endtask

  // A replay lost again while a NAK on the other side of the sequence wrap is outstanding
  task automatic test_corner_wrap_replay();
    int first_seq;
    int second_seq;
    int from_a;
    int from_b;
    longint start;
    longint nak_first_at;
    longint nak_second_at;
    lmg_flit_rec_t first_copies[$];
    lmg_flit_rec_t second_copies[$];
    first_seq = 1020;
    second_seq = 1;
    set_channels(16, 0, 1'b0);
    bring_up(1'b0);
    chan[TileA][0].log_enable = 1'b1;
    chan[TileB][0].log_enable = 1'b1;
    configure_traffic(TileA, 0, 1 << 30, 4'hF, 16, 32);
    src[TileA][0].gen_depth = 4;

    // Arm both losses shortly before the wrap
    start = cycle;
    while (chan[TileA][0].newest_seq < 960) begin
      if (cycle - start > 20000) lmg_tb_log::fail($sformatf("corner_wrap_replay: sequence %0d after 20000 cycles", chan[TileA][0].newest_seq));
      wait_cycles(8);
    end
    if (chan[TileA][0].newest_seq >= first_seq - 8) lmg_tb_log::fail("corner_wrap_replay: armed too late");
    from_a = chan[TileA][0].log.size();
    from_b = chan[TileB][0].log.size();
    chan[TileA][0].kill_copies(first_seq, 1, 3);
    chan[TileA][0].kill_copies(second_seq, 1, 1);
    lmg_tb_log::info($sformatf("corner_wrap_replay: at sequence %0d, destroying copies 1 to 3 of %0d and copy 1 of %0d",
                               chan[TileA][0].newest_seq, first_seq, second_seq));
    start = cycle;
    while (chan[TileA][0].copies(first_seq) < 4) begin
      if (cycle - start > 6000) lmg_tb_log::fail($sformatf("corner_wrap_replay: %0d copies of %0d after 6000 cycles", chan[TileA][0].copies(first_seq), first_seq));
      wait_cycles(16);
    end
    src[TileA][0].gen_remaining = 0;
    wait_drain(100000);

    // The second replay of the first flit was lost while the NAK of the second was outstanding
    corner_copies(TileA, 0, from_a, first_seq, first_copies);
    corner_copies(TileA, 0, from_a, second_seq, second_copies);
    nak_first_at = -1;
    nak_second_at = -1;
    for (int i = from_b; i < chan[TileB][0].log.size(); i++) begin
      lmg_flit_rec_t rec;
      rec = chan[TileB][0].log[i];
      if (rec.header.ack_type != AckNak || rec.destroyed) continue;
      if (int'(rec.header.ack_seq) == first_seq && nak_first_at < 0) nak_first_at = rec.second_cycle + longint'(chan[TileB][0].delay);
      if (int'(rec.header.ack_seq) == second_seq && nak_second_at < 0) nak_second_at = rec.second_cycle + longint'(chan[TileB][0].delay);
    end
    foreach (first_copies[i]) begin
      lmg_tb_log::info($sformatf("corner_wrap_replay: copy %0d of %0d on A's lanes at cycle %0d%s", i + 1, first_seq,
                                 first_copies[i].first_cycle, first_copies[i].destroyed ? ", destroyed" : ""));
    end
    lmg_tb_log::info($sformatf("corner_wrap_replay: NAK of %0d at A at cycle %0d, NAK of %0d at cycle %0d, %0d copies of %0d",
                               first_seq, nak_first_at, second_seq, nak_second_at, second_copies.size(), second_seq));
    if (first_copies.size() != 4 || !first_copies[0].destroyed || !first_copies[1].destroyed || !first_copies[2].destroyed ||
        first_copies[3].destroyed) begin
      lmg_tb_log::fail($sformatf("corner_wrap_replay: %0d copies of %0d, expected three destroyed and one delivered", first_copies.size(), first_seq));
    end
    if (second_copies.size() < 2 || !second_copies[0].destroyed || second_copies[1].destroyed) begin
      lmg_tb_log::fail($sformatf("corner_wrap_replay: sequence %0d was not lost once and then replayed", second_seq));
    end
    if (nak_first_at < 0 || nak_second_at < 0) lmg_tb_log::fail("corner_wrap_replay: a hole was never NAKed");
    if (nak_second_at + 24 > first_copies[2].first_cycle) begin
      lmg_tb_log::fail($sformatf("corner_wrap_replay: second replay of %0d sent before the NAK of %0d was taken", first_seq, second_seq));
    end
    corner_expect_counter(TileA, 0, CntTimerExpiry, ">=", 1);
    corner_no_retrain();
    print_counters(TileA, 0);
    finish_test();
  endtask

  // Every flit that carries an ACK back to A is lost for longer than A's replay timer
  task automatic test_corner_lost_ack();
    int from_b;
    int count;
    longint start;
    longint first_kill;
    longint last_kill;
    count = 200;
    set_channels(16, 0, 1'b0);
    bring_up(1'b0);
    chan[TileB][0].log_enable = 1'b1;

    // Raise A's loss-of-lock run and error-rate threshold above the planned run of losses
    reg_write(TileA, port_reg(0, RegLockLoss), 32'd250);
    reg_write(TileA, port_reg(0, RegErrorWindow), (32'd1000 << 16) | 32'd12);
    configure_traffic(TileA, 0, 1 << 30, 4'hF, 16, 32);
    src[TileA][0].gen_depth = 4;
    wait_cycles(1000);
    corner_expect_counter(TileA, 0, CntTimerExpiry, "==", 0);
    from_b = chan[TileB][0].log.size();
    chan[TileB][0].kill_acks(AckAck, count);
    lmg_tb_log::info($sformatf("corner_lost_ack: destroying the next %0d flits from B that carry an ACK", count));
    start = cycle;
    while (chan[TileB][0].ack_killed < count) begin
      if (cycle - start > 3000) lmg_tb_log::fail($sformatf("corner_lost_ack: only %0d ACK flits after 3000 cycles", chan[TileB][0].ack_killed));
      wait_cycles(16);
    end
    wait_cycles(1000);
    src[TileA][0].gen_remaining = 0;
    wait_drain(100000);

    // Every destroyed flit carried an ACK, and the losses outlasted the timer period of 256
    first_kill = -1;
    last_kill = -1;
    for (int i = from_b; i < chan[TileB][0].log.size(); i++) begin
      lmg_flit_rec_t rec;
      rec = chan[TileB][0].log[i];
      if (!rec.destroyed) continue;
      if (rec.header.ack_type != AckAck) lmg_tb_log::fail("corner_lost_ack: a destroyed flit carried no ACK");
      if (first_kill < 0) first_kill = rec.first_cycle;
      last_kill = rec.first_cycle;
    end
    lmg_tb_log::info($sformatf("corner_lost_ack: %0d ACK flits destroyed over cycles %0d to %0d", chan[TileB][0].destroyed,
                               first_kill, last_kill));
    if (chan[TileB][0].destroyed != longint'(count)) lmg_tb_log::fail("corner_lost_ack: destroyed flits differ from the ACK flits chosen");
    if (last_kill - first_kill <= 256 + 64) lmg_tb_log::fail("corner_lost_ack: ACKs lost for less than the timer period");
    corner_expect_counter(TileA, 0, CntTimerExpiry, ">=", 1);
    corner_expect_counter(TileA, 0, CntReplay, ">=", 1);
    corner_expect_counter(TileB, 0, CntDuplicate, ">=", 1);
    corner_no_retrain();
    print_counters(TileA, 0);
    finish_test();
  endtask

  // A flit is lost and so is the only NAK of its hole
  task automatic test_corner_lost_nak();
    int from_a;
    int from_b;
    int seq;
    int naks_lost;
    int naks_kept;
    longint start;
    lmg_flit_rec_t copies[$];
    set_channels(16, 0, 1'b0);
    bring_up(1'b0);
    chan[TileA][0].log_enable = 1'b1;
    chan[TileB][0].log_enable = 1'b1;
    configure_traffic(TileA, 0, 1 << 30, 4'hF, 16, 32);
    src[TileA][0].gen_depth = 4;
    wait_cycles(1000);
    from_a = chan[TileA][0].log.size();
    from_b = chan[TileB][0].log.size();
    chan[TileA][0].kill_next(1, 1);
    chan[TileB][0].kill_acks(AckNak, 1);
    start = cycle;
    while (chan[TileA][0].picked_seq < 0 || chan[TileA][0].copies(chan[TileA][0].picked_seq) < 2) begin
      if (cycle - start > 3000) lmg_tb_log::fail("corner_lost_nak: the lost flit was not sent again within 3000 cycles");
      wait_cycles(16);
    end
    seq = chan[TileA][0].picked_seq;
    wait_cycles(500);
    src[TileA][0].gen_remaining = 0;
    wait_drain(100000);

    // The one NAK of the hole was the flit destroyed, and the second copy got through
    naks_lost = 0;
    naks_kept = 0;
    for (int i = from_b; i < chan[TileB][0].log.size(); i++) begin
      lmg_flit_rec_t rec;
      rec = chan[TileB][0].log[i];
      if (rec.destroyed && (rec.header.ack_type != AckNak || int'(rec.header.ack_seq) != seq)) begin
        lmg_tb_log::fail("corner_lost_nak: a destroyed flit from B carried no NAK of the hole");
      end
      if (rec.header.ack_type == AckNak) begin
        if (rec.destroyed) naks_lost++;
        else naks_kept++;
      end
    end
    corner_copies(TileA, 0, from_a, seq, copies);
    lmg_tb_log::info($sformatf("corner_lost_nak: sequence %0d sent %0d times, %0d NAKs lost, %0d delivered", seq,
                               copies.size(), naks_lost, naks_kept));
    if (naks_lost != 1 || naks_kept != 0) lmg_tb_log::fail("corner_lost_nak: expected exactly one NAK, destroyed");
    if (copies.size() != 2 || !copies[0].destroyed || copies[1].destroyed) lmg_tb_log::fail("corner_lost_nak: expected one loss and one replay");
    corner_expect_counter(TileA, 0, CntTimerExpiry, ">=", 1);
    corner_expect_counter(TileA, 0, CntNakReceived, "==", 0);
    corner_expect_counter(TileB, 0, CntNakSent, "==", 1);
    corner_no_retrain();
    print_counters(TileA, 0);
    finish_test();
  endtask

  // The replay timer expires with eight NAKed sequences queued and the flit at the ACK point not queued
  task automatic test_corner_gbn_queue_full();
    int holes;
    int base;
    int from_a;
    int from_b;
    int naks_lost;
    int naks_kept;
    longint start;
    lmg_flit_rec_t copies[$];
    holes = 8;
    set_channels(16, 0, 1'b0);
    bring_up(1'b0);
    chan[TileA][0].log_enable = 1'b1;
    chan[TileB][0].log_enable = 1'b1;
    configure_traffic(TileA, 0, 1 << 30, 4'hF, 16, 32);
    src[TileA][0].gen_depth = 4;
    wait_cycles(1000);
    corner_expect_counter(TileA, 0, CntTimerExpiry, "==", 0);
    corner_expect_counter(TileA, 0, CntGoBackN, "==", 0);

    // Lose the first flit and its NAK, then the next eight flits and their first replays
    from_a = chan[TileA][0].log.size();
    from_b = chan[TileB][0].log.size();
    base = (chan[TileA][0].newest_seq + 24) & 1023;
    chan[TileA][0].kill_copies(base, 1, 1);
    for (int k = 1; k <= holes; k++) chan[TileA][0].kill_copies((base + k) & 1023, 1, 2);
    chan[TileB][0].kill_acks(AckNak, 1);
    lmg_tb_log::info($sformatf("corner_gbn_queue_full: at sequence %0d, destroying copy 1 of %0d, copies 1 and 2 of %0d to %0d and the next NAK from B",
                               chan[TileA][0].newest_seq, base, (base + 1) & 1023, (base + holes) & 1023));

    // Wait for go-back-N to resend the first flit
    start = cycle;
    while (chan[TileA][0].copies(base) < 2) begin
      if (cycle - start > 4000) lmg_tb_log::fail($sformatf("corner_gbn_queue_full: %0d copies of %0d after 4000 cycles", chan[TileA][0].copies(base), base));
      wait_cycles(16);
    end
    wait_cycles(500);
    src[TileA][0].gen_remaining = 0;
    wait_drain(100000);

    // One NAK lost, that of the first hole, and the other eight delivered
    naks_lost = 0;
    naks_kept = 0;
    for (int i = from_b; i < chan[TileB][0].log.size(); i++) begin
      lmg_flit_rec_t rec;
      rec = chan[TileB][0].log[i];
      if (rec.destroyed && (rec.header.ack_type != AckNak || int'(rec.header.ack_seq) != base)) begin
        lmg_tb_log::fail("corner_gbn_queue_full: a destroyed flit from B carried no NAK of the first hole");
      end
      if (rec.header.ack_type == AckNak) begin
        if (rec.destroyed) naks_lost++;
        else naks_kept++;
      end
    end
    lmg_tb_log::info($sformatf("corner_gbn_queue_full: %0d NAKs from B lost, %0d delivered", naks_lost, naks_kept));
    if (naks_lost != 1 || naks_kept != holes) lmg_tb_log::fail($sformatf("corner_gbn_queue_full: expected one NAK lost and %0d delivered", holes));

    // The first hole sent twice, each other hole three times with the first two lost
    corner_copies(TileA, 0, from_a, base, copies);
    foreach (copies[i]) begin
      lmg_tb_log::info($sformatf("corner_gbn_queue_full: copy %0d of %0d on A's lanes at cycle %0d%s", i + 1, base,
                                 copies[i].first_cycle, copies[i].destroyed ? ", destroyed" : ""));
    end
    if (copies.size() != 2 || !copies[0].destroyed || copies[1].destroyed) lmg_tb_log::fail($sformatf("corner_gbn_queue_full: %0d copies of %0d, expected one lost and one delivered", copies.size(), base));
    for (int k = 1; k <= holes; k++) begin
      int seq;
      seq = (base + k) & 1023;
      corner_copies(TileA, 0, from_a, seq, copies);
      if (copies.size() != 3 || !copies[0].destroyed || !copies[1].destroyed || copies[2].destroyed) begin
        lmg_tb_log::fail($sformatf("corner_gbn_queue_full: %0d copies of %0d, expected two lost and one delivered", copies.size(), seq));
      end
    end

    // Go-back-N started once, by the timer with the NAK queue full
    lmg_tb_log::info($sformatf("corner_gbn_queue_full: go-back-N starts on A port 0: %0d by the timer with the queue full (%0d used, full %0b), %0d by another cause",
                               probe_gbn_timer_full[0], probe_gbn_queue_used[0], probe_gbn_queue_full[0],
                               probe_gbn_nak_third[0] + probe_gbn_other[0]));
    if (probe_gbn_timer_full[0] != 1 || probe_gbn_nak_third[0] + probe_gbn_other[0] != 0) begin
      lmg_tb_log::fail("corner_gbn_queue_full: go-back-N was not started once, by the timer");
    end
    if (probe_gbn_queue_full[0] !== 1'b1 || probe_gbn_queue_used[0] != holes) lmg_tb_log::fail("corner_gbn_queue_full: the NAK queue was not full at the timer expiry");
    corner_expect_counter(TileA, 0, CntGoBackN, "==", 1);
    corner_expect_counter(TileA, 0, CntTimerExpiry, "==", 1);
    corner_expect_counter(TileA, 0, CntNakReceived, "==", holes);
    corner_expect_counter(TileB, 0, CntNakSent, "==", holes + 1);
    corner_no_retrain();
    print_counters(TileA, 0);
    finish_test();
  endtask

  // The one NAK of a hole reaches the sender after the timer has replayed the hole three times
  task automatic test_corner_nak_third_replay();
    int seq;
    int from_a;
    longint start;
    longint cut_before;
    lmg_flit_rec_t copies[$];
    set_channels(16, 0, 1'b0);
    bring_up(1'b0);
    chan[TileA][0].log_enable = 1'b1;
    configure_traffic(TileA, 0, 1 << 30, 4'hF, 16, 32);
    src[TileA][0].gen_depth = 4;
    wait_cycles(1000);
    corner_expect_counter(TileA, 0, CntTimerExpiry, "==", 0);

    // Cut every flit from A, counting the copies of the first sequence cut without destroying any
    from_a = chan[TileA][0].log.size();
    seq = (chan[TileA][0].newest_seq + 1) & 1023;
    chan[TileA][0].kill_copies(seq, 1, 0);
    cut_before = chan[TileA][0].flits_cut;
    chan[TileA][0].cut_flits = 1 << 30;
    lmg_tb_log::info($sformatf("corner_nak_third_replay: cutting A->B port 0 from sequence %0d", seq));

    // End the cut once the timer has resent the hole three times, before its fourth expiry
    start = cycle;
    while (chan[TileA][0].copies(seq) < 4) begin
      if (cycle - start > 3000) lmg_tb_log::fail($sformatf("corner_nak_third_replay: %0d copies of %0d after 3000 cycles", chan[TileA][0].copies(seq), seq));
      wait_cycles(1);
    end
    chan[TileA][0].cut_flits = 0;
    lmg_tb_log::info($sformatf("corner_nak_third_replay: cut ended after %0d flits and %0d cycles", chan[TileA][0].flits_cut - cut_before,
                               cycle - start));
    start = cycle;
    while (chan[TileA][0].copies(seq) < 5) begin
      if (cycle - start > 3000) lmg_tb_log::fail($sformatf("corner_nak_third_replay: hole %0d not resent after the cut", seq));
      wait_cycles(16);
    end
    wait_cycles(500);
    src[TileA][0].gen_remaining = 0;
    wait_drain(100000);

    // Four copies cut, the fifth sent by go-back-N on the NAK
    corner_copies(TileA, 0, from_a, seq, copies);
    foreach (copies[i]) begin
      lmg_tb_log::info($sformatf("corner_nak_third_replay: copy %0d of %0d on A's lanes at cycle %0d", i + 1, seq, copies[i].first_cycle));
    end
    lmg_tb_log::info($sformatf("corner_nak_third_replay: go-back-N starts on A port 0: %0d by a NAK after three replays, %0d by the timer with the queue full, %0d by another cause",
                               probe_gbn_nak_third[0], probe_gbn_timer_full[0], probe_gbn_other[0]));
    if (copies.size() != 5) lmg_tb_log::fail($sformatf("corner_nak_third_replay: %0d copies of %0d, expected five", copies.size(), seq));
    if (probe_gbn_nak_third[0] != 1 || probe_gbn_timer_full[0] + probe_gbn_other[0] != 0) begin
      lmg_tb_log::fail("corner_nak_third_replay: go-back-N was not started once, by a NAK after three replays");
    end
    corner_expect_counter(TileA, 0, CntGoBackN, "==", 1);
    corner_expect_counter(TileA, 0, CntTimerExpiry, "==", 3);
    corner_expect_counter(TileA, 0, CntNakReceived, ">=", 1);
    corner_no_retrain();
    print_counters(TileA, 0);
    finish_test();
  endtask

  // Retrain while the flit at release keeps being lost and the reorder buffer holds 128 or more
  task automatic test_corner_retrain_half_full();
    int from_a;
    int seq;
    int held;
    longint start;
    logic [31:0] seq_reg;
    lmg_flit_rec_t copies[$];
    set_channels(16, 0, 1'b0);
    bring_up(1'b0);
    chan[TileA][0].log_enable = 1'b1;
    configure_traffic(TileA, 0, 1 << 30, 4'hF, 16, 32);
    src[TileA][0].gen_depth = 4;
    wait_cycles(1000);
    from_a = chan[TileA][0].log.size();
    chan[TileA][0].kill_next(1, -1);

    // Hold until B has 140 flits behind the hole and a replay of it was lost
    start = cycle;
    forever begin
      seq = chan[TileA][0].picked_seq;
      if (seq >= 0 && chan[TileA][0].copies(seq) >= 2 && corner_held(TileA, 0, from_a, seq) >= 140) break;
      if (cycle - start > 4000) lmg_tb_log::fail("corner_retrain_half_full: reorder buffer did not fill within 4000 cycles");
      wait_cycles(16);
    end
    reg_read(TileB, port_reg(0, RegSeq), seq_reg);
    held = corner_held(TileA, 0, from_a, seq);
    lmg_tb_log::info($sformatf("corner_retrain_half_full: B release %0d, hole %0d, %0d flits held, %0d copies of the hole sent",
                               seq_reg[25:16], seq, held, chan[TileA][0].copies(seq)));
    if (int'(seq_reg[25:16]) != seq) lmg_tb_log::fail("corner_retrain_half_full: B's release pointer is not at the hole");
    if (held < 128) lmg_tb_log::fail("corner_retrain_half_full: fewer than 128 flits held at the retrain");
    reg_write(TileB, port_reg(0, RegPortCtrl), CtrlEnable | CtrlRetrain);
    chan[TileA][0].release_seq(seq);
    wait_cycles(200);
    wait_links('1, 40000);
    wait_cycles(2000);
    src[TileA][0].gen_remaining = 0;
    wait_drain(100000);
    corner_copies(TileA, 0, from_a, seq, copies);
    foreach (copies[i]) begin
      lmg_tb_log::info($sformatf("corner_retrain_half_full: copy %0d of %0d at cycle %0d%s", i + 1, seq, copies[i].first_cycle,
                                 copies[i].destroyed ? ", destroyed" : ""));
    end
    if (copies.size() < 3 || copies[copies.size()-1].destroyed) lmg_tb_log::fail("corner_retrain_half_full: the hole was never resent after the retrain");
    corner_expect_counter(TileB, 0, CntRetrain, ">=", 1);
    corner_expect_counter(TileB, 0, CntOutOfWindow, "==", 0);
    corner_expect_counter(TileA, 0, CntLostMessage, "==", 0);
    corner_expect_counter(TileB, 0, CntLostMessage, "==", 0);
    print_counters(TileA, 0);
    print_counters(TileB, 0);
    finish_test();
  endtask

  // One explicit context: rank r on port ports[r], slots per port from base
  function automatic lmg_red_ctx_cfg corner_ctx(int id, lmg_fmt_e fmt, int ranks, int ports[MaxRanks], int slots,
                                               int base, int chunks);
    lmg_red_ctx_cfg cfg;
    cfg = new();
    cfg.id = id;
    cfg.fmt = fmt;
    cfg.op = OpSum;
    cfg.ranks = ranks;
    for (int r = 0; r < MaxRanks; r++) cfg.rank_port[r] = r < ranks ? ports[r] : 0;
    for (int p = 0; p < NumPorts; p++) begin
      cfg.slot_count[p] = cfg.rank_on_port(p) >= 0 ? slots : 0;
      cfg.slot_base[p] = base;
    end
    cfg.chunks = chunks;
    return cfg;
  endfunction

  // Rank 0 held by three failed replays of one flit while other contexts keep completing
  task automatic test_corner_rank0_held();
    lmg_red_ctx_cfg list[$];
    int ports[MaxRanks];
    int from_a;
    int seq;
    int held_start[4];
    int free_start;
    int free_end;
    longint start;
    lmg_flit_rec_t copies[$];
    set_channels(16, 0, 1'b0);
    red_bring_up();
    for (int i = 0; i < 4; i++) begin
      ports = '{0, 1, 2, 3};
      list.push_back(corner_ctx(i, i % 2 == 0 ? FmtFp32 : FmtBf16, 4, ports, 8, 8 * i, 64));
    end
    for (int i = 0; i < 4; i++) begin
      ports = '{1 + i % 3, 1 + (i + 1) % 3, 1 + (i + 2) % 3, 0};
      list.push_back(corner_ctx(4 + i, i % 2 == 0 ? FmtBf16 : FmtInt32, 3, ports, 8, 32 + 8 * i, 160));
    end
    chan[TileA][0].log_enable = 1'b1;
    red_program(list, '1);
    wait_cycles(600);
    from_a = chan[TileA][0].log.size();
    chan[TileA][0].kill_next(1, 4);
    lmg_tb_log::info("corner_rank0_held: destroying the next rank 0 flit on A port 0 and its first three replays");

    // Snapshot results when the flit is first lost and when go-back-N resends it
    start = cycle;
    while (chan[TileA][0].picked_seq < 0 || chan[TileA][0].copies(chan[TileA][0].picked_seq) < 1) begin
      if (cycle - start > 3000) lmg_tb_log::fail("corner_rank0_held: no rank 0 flit within 3000 cycles");
      wait_cycles(1);
    end
    seq = chan[TileA][0].picked_seq;
    foreach (held_start[i]) held_start[i] = red.next_result[0][i];
    free_start = 0;
    for (int i = 4; i < 8; i++) free_start += red.next_result[0][i];
    while (chan[TileA][0].copies(seq) < 5) begin
      if (cycle - start > 6000) lmg_tb_log::fail($sformatf("corner_rank0_held: %0d copies of %0d after 6000 cycles", chan[TileA][0].copies(seq), seq));
      wait_cycles(1);
    end
    free_end = 0;
    for (int i = 4; i < 8; i++) free_end += red.next_result[0][i];
    lmg_tb_log::info($sformatf("corner_rank0_held: during the hold of %0d cycles the free contexts completed %0d results, the held contexts %0d %0d %0d %0d",
                               cycle - start, free_end - free_start, red.next_result[0][0] - held_start[0],
                               red.next_result[0][1] - held_start[1], red.next_result[0][2] - held_start[2],
                               red.next_result[0][3] - held_start[3]));
    if (free_end == free_start) lmg_tb_log::fail("corner_rank0_held: no other context completed during the hold");
    for (int i = 0; i < 4; i++) begin
      // Only chunks whose rank 0 was staged before the loss may complete during the hold
      if (red.next_result[0][i] - held_start[i] > 8) lmg_tb_log::fail($sformatf("corner_rank0_held: context %0d was not held", i));
      if (red.next_result[0][i] >= list[i].chunks) lmg_tb_log::fail($sformatf("corner_rank0_held: context %0d finished inside the hold", i));
    end
    for (int i = 4; i < 8; i++) begin
      if (red.next_result[0][i] >= list[i].chunks) lmg_tb_log::fail($sformatf("corner_rank0_held: context %0d finished before the hold ended", i));
    end
    wait_drain(200000);
    corner_copies(TileA, 0, from_a, seq, copies);
    if (copies.size() < 5 || !copies[0].destroyed || !copies[1].destroyed || !copies[2].destroyed || !copies[3].destroyed ||
        copies[4].destroyed) begin
      lmg_tb_log::fail($sformatf("corner_rank0_held: %0d copies of %0d, expected four destroyed then one delivered", copies.size(), seq));
    end
    corner_expect_counter(TileA, 0, CntGoBackN, ">=", 1);
    corner_expect_counter(TileA, 0, CntReplay, ">=", 4);
    print_counters(TileA, 0);
    red_check_counters(total_chunks(list));
    lmg_tb_log::info($sformatf("corner_rank0_held: %0d results checked bit for bit", red.results_checked));
    finish_test();
  endtask

  task automatic corner_send_rank0(int c, int k);
    lmg_msg m;
    m = new();
    m.src_tile = TileA;
    m.port = 0;
    m.vc = VcReduction;
    m.kind = MsgContribution;
    m.payload = red.contribution(c, k, 0);
    src[TileA][0].queue_message(m);
  endtask

  // A well-formed contribution beyond the credit of its rank
  task automatic corner_send_extra(int c, int k, int r, int p);
    lmg_msg m;
    lmg_red_header_t h;
    block_t b;
    b = red.random_block(test_rng, red.ctx[c].fmt);
    h = '0;
    h.checksum = red.checksum(b);
    h.context_id = ContextBits'(c);
    h.chunk = ChunkBits'(k);
    h.rank = RankBits'(r);
    h.fmt = red.ctx[c].fmt;
    h.op = red.ctx[c].op;
    m = new();
    m.src_tile = TileA;
    m.port = p;
    m.vc = VcReduction;
    m.kind = MsgContribution;
    m.payload.push_back(granule_t'(h));
    for (int i = 0; i < BlockBytes / GranuleBytes; i++) m.payload.push_back(b[GranuleBits*i+:GranuleBits]);
    sb.wire_extra[granule_t'(h)] = m.payload;
    src[TileA][p].queue_message(m);
  endtask

  task automatic corner_wait_result(int c, int k, int timeout);
    longint start;
    start = cycle;
    while (red.next_result[0][c] <= k) begin
      if (cycle - start > longint'(timeout)) lmg_tb_log::fail($sformatf("%s: no result for context %0d chunk %0d", test_name, c, k));
      wait_cycles(4);
    end
  endtask

  function automatic longint corner_next_data(int t, int p, int from, int nth);
    int n;
    n = 0;
    for (int i = from; i < chan[t][p].log.size(); i++) begin
      if (!chan[t][p].log[i].header.data) continue;
      if (n == nth) return chan[t][p].log[i].second_cycle;
      n++;
    end
    return -1;
  endfunction

  // Cycle of the second half of the flit in which each message on a VC ends, first copies only
  function automatic void corner_message_ends(int t, int p, int from, lmg_vc_e vc, ref longint ends[$]);
    bit seen[int];
    ends.delete();
    for (int i = from; i < chan[t][p].log.size(); i++) begin
      lmg_flit_rec_t rec;
      rec = chan[t][p].log[i];
      if (!rec.header.data || seen.exists(int'(rec.header.seq))) continue;
      seen[int'(rec.header.seq)] = 1'b1;
      for (int n = 0; n < int'(rec.ends[vc]); n++) ends.push_back(rec.second_cycle);
    end
  endfunction

  // Residue errors on the final beat of a context: once re-executed, twice poisoned
  task automatic test_corner_residue_last();
    lmg_red_ctx_cfg list[$];
    int ports[MaxRanks];
    int chunks;
    int attempts;
    int from_0;
    int from_1;
    longint final_at;
    longint extra_at[$];
    logic [31:0] value;
    logic [31:0] residues;
    logic [31:0] poisoned;
    bit poison_seen;
    chunks = 4;
    attempts = 8;
    set_channels(16, 0, 1'b0);
    red_bring_up();
    ports = '{0, 1, 2, 3};

    // One staging slot per port, so a slot is free again only when its chunk is released
    list.push_back(corner_ctx(0, FmtFp32, 4, ports, 1, 0, chunks));
    for (int a = 0; a < attempts; a++) list.push_back(corner_ctx(1 + a, FmtFp32, 4, ports, 1, 1 + a, 1));
    for (int a = 0; a < attempts; a++) red.poison_allowed[1 + a] = 1'b1;
    chan[TileA][0].log_enable = 1'b1;
    chan[TileA][1].log_enable = 1'b1;
    red_program(list, '1, longint'(1) << 40);

    // Rank 0 from the test, every chunk but the last
    for (int k = 0; k < chunks - 1; k++) begin
      corner_send_rank0(0, k);
      corner_wait_result(0, k, 5000);
    end
    for (int p = 1; p < NumPorts; p++) begin
      while (accel[p].next_chunk[0] < chunks) wait_cycles(4);
    end
    wait_cycles(300);
    reg_expect(TileB, RedBase + RegRedResidues, 0);

    // Arm the error, then send the last operand of the context
    reg_write(TileB, RedBase + RegRedInject, 32'h8000_0205);
    reg_expect(TileB, RedBase + RegRedInject, 32'h8000_0205);
    from_0 = chan[TileA][0].log.size();
    from_1 = chan[TileA][1].log.size();
    corner_send_rank0(0, chunks - 1);

    // Contributions beyond rank 1's credit must find its one slot still held
    wait_cycles(6);
    corner_send_extra(0, chunks, 1, 1);
    wait_cycles(16);
    corner_send_extra(0, chunks, 1, 1);
    corner_wait_result(0, chunks - 1, 5000);
    wait_cycles(300);
    final_at = corner_next_data(TileA, 0, from_0, 0);
    corner_message_ends(TileA, 1, from_1, VcReduction, extra_at);
    if (final_at < 0 || extra_at.size() != 2) begin
      lmg_tb_log::fail($sformatf("corner_residue_last: %0d reduction messages ended on A port 1 after the last operand, expected the two extra contributions",
                                 extra_at.size()));
    end
    lmg_tb_log::info($sformatf("corner_residue_last: last operand on A port 0 at cycle %0d, extra contributions on port 1 complete %0d and %0d cycles later",
                               final_at, extra_at[0] - final_at, extra_at[1] - final_at));

    // Both are complete before a twice-executed beat of 16 ALU cycles can have verified
    if (extra_at[0] - final_at > 28 || extra_at[1] - final_at > 28) begin
      lmg_tb_log::fail("corner_residue_last: extra contributions not complete within 28 cycles of the last operand");
    end
    reg_expect(TileB, RedBase + RegRedResidues, 1);
    reg_expect(TileB, RedBase + RegRedPoisoned, 0);
    reg_expect(TileB, RedBase + RegRedInject, 0, 32'h8000_0000);
    reg_expect(TileB, RedBase + RegRedDiscards, 2);
    corner_expect_counter(TileB, 1, CntVc2Discard, "==", 2);
    lmg_tb_log::info("corner_residue_last: last beat re-executed, result exact, both extra contributions discarded");

    // Arm again while the failed beat is in the ALU, at a later offset each attempt
    poison_seen = 1'b0;
    for (int a = 0; a < attempts; a++) begin
      int c;
      int offset;
      longint sent_at;
      longint seen_poisoned;
      logic [31:0] residues_before;
      logic [31:0] poisoned_before;
      c = 1 + a;
      offset = 6 * a;
      if (poison_seen) begin
        corner_send_rank0(c, 0);
        corner_wait_result(c, 0, 5000);
        continue;
      end
      reg_read(TileB, RedBase + RegRedResidues, residues_before);
      reg_read(TileB, RedBase + RegRedPoisoned, poisoned_before);
      seen_poisoned = red.poisoned;
      reg_write(TileB, RedBase + RegRedInject, 32'h8000_0203);
      from_0 = chan[TileA][0].log.size();
      corner_send_rank0(c, 0);
      sent_at = -1;
      while (sent_at < 0) begin
        wait_cycles(1);
        sent_at = corner_next_data(TileA, 0, from_0, 0);
      end
      while (cycle < sent_at + longint'(offset)) wait_cycles(1);
      reg_write(TileB, RedBase + RegRedInject, 32'h8000_0203);
      corner_wait_result(c, 0, 5000);
      wait_cycles(100);
      reg_read(TileB, RedBase + RegRedResidues, residues);
      reg_read(TileB, RedBase + RegRedPoisoned, poisoned);
      reg_read(TileB, RedBase + RegRedInject, value);
      if (value[31]) reg_write(TileB, RedBase + RegRedInject, 32'h0);
      lmg_tb_log::info($sformatf("corner_residue_last: context %0d, second arm %0d cycles after the flit: %0d residue errors, %0d poisoned, arm %0s",
                                 c, offset, residues - residues_before, poisoned - poisoned_before, value[31] ? "left unused" : "used"));
      if (residues - residues_before == 2) begin
        if (poisoned - poisoned_before != 1 || red.poisoned - seen_poisoned != NumPorts) begin
          lmg_tb_log::fail($sformatf("corner_residue_last: context %0d failed twice but was not sent poisoned to every port", c));
        end
        poison_seen = 1'b1;
      end else if (residues - residues_before != 1 || poisoned != poisoned_before || red.poisoned != seen_poisoned) begin
        lmg_tb_log::fail($sformatf("corner_residue_last: context %0d with one residue error: %0d errors, %0d poisoned", c,
                                   residues - residues_before, poisoned - poisoned_before));
      end
    end
    if (!poison_seen) lmg_tb_log::fail("corner_residue_last: the second error never reached the re-executed beat");
    wait_drain(50000);
    reg_read(TileB, RedBase + RegRedResults, value);
    if (value != 32'(total_chunks(list))) lmg_tb_log::fail($sformatf("corner_residue_last: RESULTS %0d, expected %0d", value, total_chunks(list)));
    reg_expect(TileB, RedBase + RegRedChecksums, 0);
    finish_test();
  endtask

  // Reduction contexts for the engine-mode re-initialization: held contexts have rank 0 on
  // port 0 and rank 1 on the held port, the others have three ranks on ports 0, 2 and 3
  localparam int ReinitHeldPort = 1;
  localparam int ReinitHole = 8;

  // Each context takes its own 12 slots on every port
  function automatic lmg_red_ctx_cfg reinit_ctx(int id, int ranks, int ports[MaxRanks], int slots, int chunks);
    lmg_red_ctx_cfg cfg;
    cfg = new();
    cfg.id = id;
    cfg.fmt = lmg_fmt_e'(test_rng.range(0, 2));
    cfg.op = lmg_op_e'(test_rng.range(0, 2));
    cfg.ranks = ranks;
    for (int r = 0; r < MaxRanks; r++) cfg.rank_port[r] = r < ranks ? ports[r] : 0;
    for (int p = 0; p < NumPorts; p++) begin
      cfg.slot_count[p] = cfg.rank_on_port(p) >= 0 ? slots : 0;
      cfg.slot_base[p] = 12 * id;
    end
    cfg.chunks = chunks;
    return cfg;
  endfunction

  // Chunks of context cfg that every rank has sent
  function automatic int reinit_sent_by_all(lmg_red_ctx_cfg cfg);
    int n;
    n = cfg.chunks;
    for (int r = 0; r < cfg.ranks; r++) begin
      if (accel[cfg.rank_port[r]].next_chunk[cfg.id] < n) n = accel[cfg.rank_port[r]].next_chunk[cfg.id];
    end
    return n;
  endfunction

  // Re-initialize B's engine-mode ports by a core reset of A, while VC 2 contributions of
  // the held contexts wait behind a hole in the reorder buffer of B's held port. The
  // contributions passed to the engine must stay staged, the held ones must be counted in
  // lost_message, and every context must complete once the held port resends what was lost.
  task automatic test_red_reinit_held();
    lmg_red_ctx_cfg held_list[$];
    lmg_red_ctx_cfg other_list[$];
    int ports[MaxRanks];
    int staged[int];
    int passed_chunks[int];
    int cut_starts;
    int dropped_vc2;
    int held_flits;
    int held_starts;
    int reinits_before[NumPorts];
    logic [31:0] discards;
    logic [31:0] value;
    longint start;
    lmg_channel ch;
    set_channels(16, 0, 1'b0);
    lost.enable = 1'b1;
    red_bring_up();
    for (int p = 0; p < NumPorts; p++) lost.engine_mode[TileB][p] = 1'b1;
    ch = chan[TileA][ReinitHeldPort];

    // Keep the held hole from ending in a retrain
    reg_write(TileA, port_reg(ReinitHeldPort, RegReplay), 32'h00FF_0100);

    // Set up both groups of contexts
    for (int i = 0; i < 4; i++) begin
      ports = '{0, ReinitHeldPort, 0, 0};
      held_list.push_back(reinit_ctx(i, 2, ports, 12, 30));
    end
    for (int i = 0; i < 4; i++) begin
      ports = '{i % 2 == 0 ? 0 : 2, i % 2 == 0 ? 2 : 3, i % 2 == 0 ? 3 : 0, 0};
      other_list.push_back(reinit_ctx(4 + i, 3, ports, 8, 400));
    end

    // Destroy every copy of one early flit of the held port, so later contributions wait behind it
    ch.kill_copies(ReinitHole, 1, -1);
    lmg_tb_log::info($sformatf("red_reinit_held: every copy of seq %0d on %s destroyed, rank 0 of contexts 0 to 3 held back",
                               ReinitHole, ch.name));
    red_program(other_list, '1);
    red_program(held_list, '1, 64'd1_000_000_000);

    // Stop the other contexts part-way and let them settle
    wait_cycles(1000);
    for (int p = 0; p < NumPorts; p++) if (p != ReinitHeldPort) accel[p].enable = 1'b0;
    wait_cycles(2500);
    foreach (other_list[i]) begin
      int done;
      done = reinit_sent_by_all(other_list[i]);
      for (int p = 0; p < NumPorts; p++) begin
        if (red.next_result[p][other_list[i].id] != done) begin
          lmg_tb_log::fail($sformatf("red_reinit_held: context %0d has %0d results on port %0d before the reset, %0d chunks sent by every rank",
                                     other_list[i].id, red.next_result[p][other_list[i].id], p, done));
        end
      end
      if (done == 0 || done == other_list[i].chunks) begin
        lmg_tb_log::fail($sformatf("red_reinit_held: context %0d not mid-collective at the reset (%0d of %0d chunks)",
                                   other_list[i].id, done, other_list[i].chunks));
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (src[TileA][p].queued() > 0 || src[TileA][p].cur != null) lmg_tb_log::fail($sformatf("red_reinit_held: source of A port %0d busy before the reset", p));
    end
    foreach (held_list[i]) begin
      if (accel[ReinitHeldPort].credit[held_list[i].id] != 0) begin
        lmg_tb_log::fail($sformatf("red_reinit_held: rank 1 of context %0d has %0d credits left", held_list[i].id,
                                   accel[ReinitHeldPort].credit[held_list[i].id]));
      end
    end

    // Check that VC 2 starts are held in B's receive path
    held_flits = $countones(probe_reorder_held[TileB][ReinitHeldPort]);
    held_starts = lost.held_vc2_now(TileB, ReinitHeldPort);
    lmg_tb_log::info($sformatf("red_reinit_held: B port %0d holds %0d flits with %0d VC 2 starts behind seq %0d (%0d copies destroyed)",
                               ReinitHeldPort, held_flits, held_starts, ReinitHole, ch.copies(ReinitHole)));
    if (held_flits == 0 || held_starts == 0) lmg_tb_log::fail("red_reinit_held: no VC 2 start held before the reset");

    // Reset A and stop destroying once it has stopped sending
    foreach (reinits_before[p]) reinits_before[p] = lost.reinits[TileB][p];
    fork
      core_reset(TileA, 1'b1);
      begin
        wait_cycles(40);
        ch.release_seq(ReinitHole);
      end
    join
    wait_cycles(500);
    sb.lossy = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      if (lost.reinits[TileB][p] != reinits_before[p] + 1) begin
        lmg_tb_log::fail($sformatf("red_reinit_held: B port %0d re-initialized %0d times after the reset", p,
                                   lost.reinits[TileB][p] - reinits_before[p]));
      end
    end
    lmg_tb_log::info($sformatf("red_reinit_held: at the re-initialization B port %0d held %0d flits and %0d VC 2 starts",
                               ReinitHeldPort, lost.held_flits[TileB][ReinitHeldPort], lost.held_vc2_starts[TileB][ReinitHeldPort]));
    if (lost.held_vc2_starts[TileB][ReinitHeldPort] == 0) lmg_tb_log::fail("red_reinit_held: no VC 2 start held at the re-initialization");
    check_lost("red_reinit_held");

    // Contributions passed to the engine form a prefix of each context, whole ones staged
    cut_starts = 0;
    foreach (held_list[i]) begin
      staged[held_list[i].id] = 0;
      passed_chunks[held_list[i].id] = 0;
    end
    foreach (lost.passed[TileB][ReinitHeldPort][i]) begin
      lmg_msg m;
      lmg_red_header_t h;
      int c;
      m = lost.passed[TileB][ReinitHeldPort][i];
      h = lmg_red_header_t'(m.payload[0]);
      c = int'(h.context_id);
      if (!staged.exists(c) || int'(h.chunk) != passed_chunks[c] || (m.end_released && staged[c] != passed_chunks[c])) begin
        lmg_tb_log::fail($sformatf("red_reinit_held: contribution of context %0d chunk %0d passed out of order", c, h.chunk));
      end
      passed_chunks[c]++;
      if (m.end_released) staged[c]++;
      else cut_starts++;
    end
    dropped_vc2 = 0;
    foreach (lost.dropped[TileB][ReinitHeldPort][i]) begin
      lmg_red_header_t h;
      h = lmg_red_header_t'(lost.dropped[TileB][ReinitHeldPort][i].payload[0]);
      if (!staged.exists(int'(h.context_id)) || int'(h.chunk) < passed_chunks[int'(h.context_id)]) begin
        lmg_tb_log::fail($sformatf("red_reinit_held: dropped contribution of context %0d chunk %0d was passed to the engine",
                                   h.context_id, h.chunk));
      end
      dropped_vc2++;
    end
    foreach (held_list[i]) begin
      int c;
      c = held_list[i].id;
      lmg_tb_log::info($sformatf("red_reinit_held: context %0d rank 1 sent %0d, %0d passed to the engine, %0d staged whole",
                                 c, accel[ReinitHeldPort].next_chunk[c], passed_chunks[c], staged[c]));
    end
    lmg_tb_log::info($sformatf("red_reinit_held: %0d contributions dropped and counted, %0d passed with their end cut", dropped_vc2,
                               cut_starts));
    if (dropped_vc2 == 0) lmg_tb_log::fail("red_reinit_held: no contribution dropped at the re-initialization");

    // Nothing of a held context issued, the others exactly up to what every rank sent
    foreach (held_list[i]) reg_expect(TileB, ctx_reg(held_list[i].id, 'h14), 32'h0, 32'hFFFF);
    foreach (other_list[i]) reg_expect(TileB, ctx_reg(other_list[i].id, 'h14), 32'(reinit_sent_by_all(other_list[i])), 32'hFFFF);
    reg_read(TileB, RedBase + RegRedDiscards, discards);
    read_counter(TileB, ReinitHeldPort, CntVc2Discard, value);
    lmg_tb_log::info($sformatf("red_reinit_held: DISCARDS %0d, vc2_discard of B port %0d %0d after the re-initialization", discards,
                               ReinitHeldPort, value));

    // Resend from the first contribution not staged, with the credits the staged ones leave
    foreach (held_list[i]) begin
      int c;
      c = held_list[i].id;
      accel[ReinitHeldPort].next_chunk[c] = staged[c];
      accel[ReinitHeldPort].credit[c] = held_list[i].slot_count[ReinitHeldPort] - staged[c];
      accel[0].hold_until[c] = 0;
    end
    for (int p = 0; p < NumPorts; p++) accel[p].enable = 1'b1;
    start = cycle;
    wait_drain(300000);
    lmg_tb_log::info($sformatf("red_reinit_held: every context completed %0d cycles after the resend, %0d results checked", cycle - start,
                               red.results_checked));
    // Only a contribution cut by the re-initialization may be discarded after it
    reg_read(TileB, RedBase + RegRedResults, value);
    if (value != 32'(total_chunks(held_list) + total_chunks(other_list))) lmg_tb_log::fail($sformatf("red_reinit_held: RESULTS %0d", value));
    reg_expect(TileB, RedBase + RegRedPoisoned, 0);
    reg_expect(TileB, RedBase + RegRedChecksums, 0);
    reg_read(TileB, RedBase + RegRedDiscards, value);
    lmg_tb_log::info($sformatf("red_reinit_held: DISCARDS %0d at the end, %0d after the re-initialization, %0d contributions cut", value,
                               discards, cut_starts));
    if (value < discards || value > discards + 32'(cut_starts)) begin
      lmg_tb_log::fail($sformatf("red_reinit_held: DISCARDS %0d, expected %0d to %0d", value, discards, discards + 32'(cut_starts)));
    end
    foreach (held_list[i]) begin
      for (int r = 0; r < held_list[i].ranks; r++) begin
        int p;
        p = held_list[i].rank_port[r];
        if (accel[p].credit[held_list[i].id] != held_list[i].slot_count[p]) begin
          lmg_tb_log::fail($sformatf("red_reinit_held: context %0d rank %0d ends with %0d credits of %0d", held_list[i].id, r,
                                     accel[p].credit[held_list[i].id], held_list[i].slot_count[p]));
        end
      end
    end
    foreach (other_list[i]) begin
      for (int r = 0; r < other_list[i].ranks; r++) begin
        int p;
        p = other_list[i].rank_port[r];
        if (accel[p].credit[other_list[i].id] != other_list[i].slot_count[p]) begin
          lmg_tb_log::fail($sformatf("red_reinit_held: context %0d rank %0d ends with %0d credits of %0d", other_list[i].id, r,
                                     accel[p].credit[other_list[i].id], other_list[i].slot_count[p]));
        end
      end
    end
    check_lost("red_reinit_held");
    finish_test();
  endtask
