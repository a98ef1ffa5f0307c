// Security-build top-level tests

  localparam int RegSecIrqEnable = 'h010;
  localparam int SecStatusTxFree0 = 4;
  localparam int SecIrqTagError = 0;
  localparam int IrqSummarySec = 5;

  // Every data flit seen on a channel went through the (key, IV) tracker and its tag check
  function automatic void sec_check_tracker();
    if (!TbCfg.EnableSec) return;
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (chan[t][p].iv == null) lmg_tb_log::fail($sformatf("security: channel %s has no IV tracker", chan[t][p].name));
        if (chan[t][p].sealed_flits != chan[t][p].data_flits) begin
          lmg_tb_log::fail($sformatf("security: channel %s opened %0d of %0d data flits", chan[t][p].name,
                                     chan[t][p].sealed_flits, chan[t][p].data_flits));
        end
      end
    end
  endfunction

  task automatic sec_wait_tx_free(int t, int p, bit slot, int timeout);
    logic [31:0] status;
    longint start;
    start = cycle;
    forever begin
      reg_read(t, sec_reg(p, RegSecStatus), status);
      if (status[SecStatusTxFree0+slot]) break;
      if (cycle - start > longint'(timeout)) begin
        lmg_tb_log::fail($sformatf("tile %s port %0d: transmit slot %0d not free after %0d cycles, STATUS %08h",
                                   tile_name(t), p, slot, timeout, status));
      end
      wait_cycles(64);
    end
  endtask

  // A LOAD of a transmit slot in use must answer PSLVERR and leave the slot valid. An accepted
  // load reloads the key already staged for that slot, so the run goes on and fails at its end.
  longint sec_loads_accepted;
  longint sec_loads_refused;

  task automatic sec_expect_refused_load(int t, int p, bit slot, string why);
    logic [31:0] rdata;
    logic [31:0] value;
    bit slverr;
    apb[t].access(1'b1, 16'(slot_reg(p, SecTxSlot0 + slot, RegSecLoad)), 32'h1, 1'b0, rdata, slverr);
    if (!slverr) begin
      sec_loads_accepted++;
      lmg_tb_log::info($sformatf("ERROR tile %s port %0d: LOAD of transmit slot %0d (%s) accepted, PSLVERR expected",
                                 tile_name(t), p, slot, why));
      sec_wait_valid(t, p, SecTxSlot0 + int'(slot));
      return;
    end
    sec_loads_refused++;
    reg_read(t, slot_reg(p, SecTxSlot0 + slot, RegSecLoad), value);
    if (value[1:0] != 2'b01) begin
      lmg_tb_log::fail($sformatf("tile %s port %0d: transmit slot %0d LOAD reads %08h after the refused load",
                                 tile_name(t), p, slot, value));
    end
  endtask

  // Move the transmit direction of tile t, port p to a fresh key in slot `to`
  task automatic sec_rotate(int t, int p, bit to);
    logic [255:0] key;
    logic [31:0] salt;
    logic [31:0] status;
    longint start;
    lmg_channel ch;
    ch = chan[t][p];
    for (int w = 0; w < 8; w++) key[32*w+:32] = test_rng.word();
    salt = test_rng.word();

    // Load the peer's receive slot first, then the local transmit slot
    sec_wait_tx_free(t, p, to, 30000);
    sec_write_slot(1 - t, p, SecRxSlot0 + int'(to), key, salt);
    sec_wait_valid(1 - t, p, SecRxSlot0 + int'(to));
    sec_write_slot(t, p, SecTxSlot0 + int'(to), key, salt);
    sec_wait_valid(t, p, SecTxSlot0 + int'(to));
    ch.load_key(to, key, salt, 1'b0);

    // Switch, destroying a flit every 16 cycles until the first new-slot flit, so that old-slot
    // flits are still waiting for their replay when the new slot takes over
    start = cycle;
    ch.expect_switch(to);
    fork
      begin
        reg_write(t, sec_reg(p, RegSecCtrl), 32'(to));
        ch.switch_written = 1'b1;
      end
      begin
        for (int i = 0; i < 6 && ch.switch_armed; i++) begin
          ch.destroy_left = 1;
          wait_cycles(16);
        end
      end
    join

    // The old slot stays in use at least until the ACK of its last flit returns, a round trip
    // after the switch, and the selected slot is in use by definition
    sec_expect_refused_load(t, p, !to, "just deselected");
    sec_expect_refused_load(t, p, to, "selected");
    reg_read(t, sec_reg(p, RegSecStatus), status);
    while (ch.switch_armed) begin
      if (cycle - start > 4000) lmg_tb_log::fail($sformatf("%s: no new data flit under slot %0d", ch.name, to));
      wait_cycles(16);
    end
    lmg_tb_log::info($sformatf("sec_key_rotation: %s now on slot %0d, switch seen %0d cycles after the CTRL write started, STATUS %08h",
                               ch.name, to, cycle - start, status));
  endtask

  // Rotate keys in both directions of every port under full traffic and a flit error rate of 1e-2
  task automatic test_sec_key_rotation();
    int switches;
    int error_ppm;
    longint across;
    longint replays;
    logic [31:0] value;
    if (!TbCfg.EnableSec) lmg_tb_log::fail("sec_key_rotation: needs the security build");
    if (!$value$plusargs("switches=%d", switches)) switches = 3;
    if (!$value$plusargs("flit_error_ppm=%d", error_ppm)) error_ppm = 10000;
    set_channels(16, 0, 1'b0);
    bring_up(1'b0);
    for (int t = 0; t < NumTiles; t++) for (int p = 0; p < NumPorts; p++) chan[t][p].slot_watch = 1'b1;
    traffic_all(1 << 30, '1);
    all_faults(error_ppm);
    wait_cycles(2000);
    for (int k = 0; k < switches; k++) begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int t = 0; t < NumTiles; t++) sec_rotate(t, p, k % 2 == 0);
      end
    end
    wait_cycles(2000);
    for (int t = 0; t < NumTiles; t++) for (int p = 0; p < NumPorts; p++) src[t][p].gen_remaining = 0;
    wait_drain(300000);
    clear_all_faults();

    // Every channel switched each time and resent old-slot flits after a switch
    across = 0;
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        lmg_channel ch;
        ch = chan[t][p];
        lmg_tb_log::info($sformatf("sec_key_rotation: %s %0d switches, %0d flits resent under the previous slot, %0d destroyed",
                                   ch.name, ch.switches_seen, ch.replays_across, ch.destroyed));
        if (ch.switches_seen != longint'(switches)) begin
          lmg_tb_log::fail($sformatf("sec_key_rotation: %s saw %0d switches of %0d", ch.name, ch.switches_seen, switches));
        end
        if (ch.replays_across == 0) lmg_tb_log::fail($sformatf("sec_key_rotation: %s resent no flit across a switch", ch.name));
        across += ch.replays_across;
        reg_read(1 - t, sec_reg(p, RegSecTagErrors), value);
        if (value != 0) lmg_tb_log::fail($sformatf("sec_key_rotation: tile %s port %0d TAG_ERRORS %0d", tile_name(1 - t), p, value));
        read_counter(1 - t, p, CntTagError, value);
        if (value != 0) lmg_tb_log::fail($sformatf("sec_key_rotation: tile %s port %0d tag_error %0d", tile_name(1 - t), p, value));
      end
    end
    sum_counter(TileA, CntReplay, replays);
    lmg_tb_log::info($sformatf("sec_key_rotation: %0d switches per direction, %0d resends across a switch, %0d replays by tile A, %0d (key, IV) pairs, %0d identical resends",
                               switches, across, replays, iv.pairs, iv.resends));
    if (replays == 0) lmg_tb_log::fail("sec_key_rotation: tile A counted no replay");
    lmg_tb_log::info($sformatf("sec_key_rotation: %0d loads of slots in use refused, %0d accepted", sec_loads_refused,
                               sec_loads_accepted));
    if (sec_loads_accepted != 0) lmg_tb_log::fail($sformatf("sec_key_rotation: %0d loads of slots in use accepted", sec_loads_accepted));
    finish_test();
  endtask

  // Forge ciphertext of chosen data flits with CRC and parity rewritten, so that only the tag
  // can catch it
  task automatic test_sec_tag_attack();
    int per_channel;
    longint start;
    bit pending;
    logic [31:0] value;
    if (!TbCfg.EnableSec) lmg_tb_log::fail("sec_tag_attack: needs the security build");
    per_channel = 3;
    set_channels(16, 0, 1'b0);
    bring_up(1'b0);

    // Enable only the tag error interrupts, from a clear state
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        reg_write(t, sec_reg(p, RegSecIrqStatus), '1);
        reg_write(t, port_reg(p, RegIrqStatus), '1);
        reg_write(t, sec_reg(p, RegSecIrqEnable), 32'(1 << SecIrqTagError));
        reg_write(t, port_reg(p, RegIrqEnable), 32'(1 << int'(CntTagError)));
        chan[t][p].log_enable = 1'b1;
      end
    end
    for (int t = 0; t < NumTiles; t++) for (int p = 0; p < NumPorts; p++) src[t][p].gap_cycles = 8;
    traffic_all(1 << 30, '1, 8, 32);
    wait_cycles(1000);
    for (int t = 0; t < NumTiles; t++) begin
      if (irq[t] !== 1'b0) lmg_tb_log::fail($sformatf("sec_tag_attack: tile %s irq %b before any attack", tile_name(t), irq[t]));
      for (int p = 0; p < NumPorts; p++) begin
        reg_read(t, sec_reg(p, RegSecIrqStatus), value);
        if (value[SecIrqTagError]) lmg_tb_log::fail($sformatf("sec_tag_attack: tile %s port %0d tag error status before any attack", tile_name(t), p));
      end
    end

    // Forge three new data flits on every channel, spaced apart
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        chan[t][p].attack_gap = 30 + 3 * (t * NumPorts + p);
        chan[t][p].attack_skip = chan[t][p].attack_gap;
        chan[t][p].attack_left = per_channel;
      end
    end
    start = cycle;
    do begin
      wait_cycles(64);
      pending = 1'b0;
      for (int t = 0; t < NumTiles; t++) for (int p = 0; p < NumPorts; p++) if (chan[t][p].attack_left > 0) pending = 1'b1;
      if (pending && cycle - start > 40000) lmg_tb_log::fail("sec_tag_attack: not every channel carried a data flit to forge");
    end while (pending);
    wait_cycles(3000);
    for (int t = 0; t < NumTiles; t++) for (int p = 0; p < NumPorts; p++) src[t][p].gen_remaining = 0;
    wait_drain(200000);

    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        lmg_channel ch;
        lmg_channel back;
        int rx;
        int naks;
        int resent;
        logic [31:0] tag_count;
        logic [31:0] tag_errors;
        ch = chan[t][p];
        back = chan[1-t][p];
        rx = 1 - t;

        // Each forged flit was NAKed by the receiver and then sent again
        naks = 0;
        resent = 0;
        foreach (ch.attack_seq[a]) begin
          longint nak_cycle;
          nak_cycle = -1;
          foreach (back.log[i]) begin
            if (back.log[i].first_cycle > ch.attack_cycle[a] && back.log[i].first_cycle < ch.attack_cycle[a] + 4000 &&
                back.log[i].header.ack_type == AckNak && int'(back.log[i].header.ack_seq) == ch.attack_seq[a]) begin
              nak_cycle = back.log[i].second_cycle;
              break;
            end
          end
          if (nak_cycle < 0) begin
            lmg_tb_log::fail($sformatf("sec_tag_attack: %s forged seq %0d in cycle %0d was never NAKed", ch.name,
                                       ch.attack_seq[a], ch.attack_cycle[a]));
          end
          naks++;
          foreach (ch.log[i]) begin
            if (ch.log[i].first_cycle > nak_cycle && ch.log[i].first_cycle < nak_cycle + 4000 && ch.log[i].header.data &&
                int'(ch.log[i].header.seq) == ch.attack_seq[a]) begin
              lmg_tb_log::info($sformatf("sec_tag_attack: %s seq %0d forged in cycle %0d, NAK sent in cycle %0d, resent in cycle %0d",
                                         ch.name, ch.attack_seq[a], ch.attack_cycle[a], nak_cycle, ch.log[i].first_cycle));
              resent++;
              break;
            end
          end
        end
        if (ch.attacked != longint'(per_channel) || resent != per_channel) begin
          lmg_tb_log::fail($sformatf("sec_tag_attack: %s forged %0d flits, %0d NAKed, %0d resent after the NAK, %0d wanted",
                                     ch.name, ch.attacked, naks, resent, per_channel));
        end

        // The receiver counted exactly the forged flits and nothing that FEC or CRC caught
        read_counter(rx, p, CntTagError, tag_count);
        reg_read(rx, sec_reg(p, RegSecTagErrors), tag_errors);
        if (tag_count != 32'(ch.attacked) || tag_errors != 32'(ch.attacked)) begin
          lmg_tb_log::fail($sformatf("sec_tag_attack: tile %s port %0d tag_error %0d, TAG_ERRORS %0d, forged %0d",
                                     tile_name(rx), p, tag_count, tag_errors, ch.attacked));
        end
        read_counter(rx, p, CntCrcError, value);
        if (value != 0) lmg_tb_log::fail($sformatf("sec_tag_attack: tile %s port %0d crc_error %0d", tile_name(rx), p, value));
        read_counter(rx, p, CntFecUncorrectable, value);
        if (value != 0) lmg_tb_log::fail($sformatf("sec_tag_attack: tile %s port %0d fec_uncorrectable %0d", tile_name(rx), p, value));
        read_counter(rx, p, CntFecCorrected, value);
        if (value != 0) lmg_tb_log::fail($sformatf("sec_tag_attack: tile %s port %0d fec_corrected %0d", tile_name(rx), p, value));

        // Interrupt status in the security window and the port, and the summary
        reg_read(rx, sec_reg(p, RegSecIrqStatus), value);
        if (!value[SecIrqTagError]) lmg_tb_log::fail($sformatf("sec_tag_attack: tile %s port %0d security IRQ_STATUS %08h", tile_name(rx), p, value));
        reg_read(rx, port_reg(p, RegIrqStatus), value);
        if (!value[int'(CntTagError)]) lmg_tb_log::fail($sformatf("sec_tag_attack: tile %s port %0d IRQ_STATUS %08h", tile_name(rx), p, value));
        reg_read(rx, RegIrqSummary, value);
        if (!value[p] || !value[IrqSummarySec]) lmg_tb_log::fail($sformatf("sec_tag_attack: tile %s IRQ_SUMMARY %08h", tile_name(rx), value));
        lmg_tb_log::info($sformatf("sec_tag_attack: %s %0d forged, %0d NAKed and resent, tile %s tag_error %0d TAG_ERRORS %0d",
                                   ch.name, ch.attacked, resent, tile_name(rx), tag_count, tag_errors));
      end
    end
    for (int t = 0; t < NumTiles; t++) begin
      if (irq[t] !== 1'b1) lmg_tb_log::fail($sformatf("sec_tag_attack: tile %s irq %b after the attack", tile_name(t), irq[t]));
    end
    finish_test();
  endtask

  // Backlog tests: a hole refilled by the replay timer, with the flits behind it held
  localparam int SecBacklogMin = 32;
  localparam int SecBacklogForged = 24;

  // Arm the next new data flit of a channel as the hole, at a flit boundary so that the hole
  // and the forging count from the same flit. The hole and its NAK replay are destroyed, so
  // the replay timer refills it. The first forged flit follows the hole after skip new flits
  // and each later one after gap more.
  task automatic sec_arm_hole(int t, int p, int forge, int skip, int gap);
    lmg_channel ch;
    longint start;
    ch = chan[t][p];
    start = cycle;
    while (!ch.locked || ch.expect_second) begin
      if (cycle - start > 200) lmg_tb_log::fail($sformatf("%s: no flit boundary within 200 cycles", ch.name));
      wait_cycles(1);
    end
    ch.kill_next(1, 2);
    ch.attack_left = forge;
    ch.attack_skip = skip;
    ch.attack_gap = gap;
  endtask

  // Distinct good data flits behind the hole that were sent before the flit that filled it
  function automatic int sec_backlog(int t, int p, int from, int hole, longint fill_cycle, int slot = -1);
    bit seen[int];
    for (int i = from; i < chan[t][p].log.size(); i++) begin
      lmg_flit_rec_t rec;
      int distance;
      rec = chan[t][p].log[i];
      distance = (int'(rec.header.seq) - hole) & 1023;
      if (!rec.header.data || rec.destroyed || distance == 0 || distance >= 256 || rec.first_cycle >= fill_cycle) continue;
      if (slot >= 0 && int'(rec.header.key_slot) != slot) continue;
      seen[int'(rec.header.seq)] = 1'b1;
    end
    return seen.size();
  endfunction

  // Wait for the hole to fill. Once 32 flits are held the receiver's release pointer must read
  // at the hole, and the backlog at the fill must be at least 32 flits.
  task automatic sec_wait_fill(int t, int p, int from, output int hole, output longint fill_cycle, output int depth);
    lmg_channel ch;
    longint start;
    logic [31:0] seq_reg;
    bit release_seen;
    int held;
    ch = chan[t][p];
    start = cycle;
    while (ch.picked_seq < 0) begin
      if (cycle - start > 2000) lmg_tb_log::fail($sformatf("%s: no new data flit to destroy within 2000 cycles", ch.name));
      wait_cycles(1);
    end
    hole = ch.picked_seq;
    release_seen = 1'b0;
    while (ch.copies(hole) < 3) begin
      if (!release_seen && corner_held(t, p, from, hole) >= SecBacklogMin) begin
        held = corner_held(t, p, from, hole);
        reg_read(1 - t, port_reg(p, RegSeq), seq_reg);
        if (ch.copies(hole) < 3) begin
          lmg_tb_log::info($sformatf("%s: %0d flits held behind hole %0d, tile %s release pointer %0d", ch.name, held, hole,
                                     tile_name(1 - t), seq_reg[25:16]));
          if (int'(seq_reg[25:16]) != hole) begin
            lmg_tb_log::fail($sformatf("%s: release pointer %0d with %0d flits held behind hole %0d", ch.name, seq_reg[25:16],
                                       held, hole));
          end
          release_seen = 1'b1;
        end
      end
      if (cycle - start > 4000) lmg_tb_log::fail($sformatf("%s: hole %0d sent %0d times in 4000 cycles", ch.name, hole, ch.copies(hole)));
      wait_cycles(2);
    end
    wait_cycles(4);

    // Find the first copy that got through
    fill_cycle = -1;
    for (int i = from; i < ch.log.size(); i++) begin
      if (ch.log[i].header.data && int'(ch.log[i].header.seq) == hole && !ch.log[i].destroyed) begin
        fill_cycle = ch.log[i].first_cycle;
        break;
      end
    end
    if (fill_cycle < 0) lmg_tb_log::fail($sformatf("%s: no copy of hole %0d got through", ch.name, hole));
    depth = sec_backlog(t, p, from, hole, fill_cycle);
    lmg_tb_log::info($sformatf("%s: hole %0d filled by copy %0d in cycle %0d, %0d flits behind it", ch.name, hole, ch.copies(hole),
                               fill_cycle, depth));
    if (!release_seen) lmg_tb_log::fail($sformatf("%s: release pointer never read with %0d flits held", ch.name, SecBacklogMin));
    if (depth < SecBacklogMin) lmg_tb_log::fail($sformatf("%s: backlog of %0d flits at the fill, %0d wanted", ch.name, depth, SecBacklogMin));
  endtask

  // Forged flits first to first + size - 1 of a channel must be the planned sequences, held
  // behind the hole, NAKed after the fill and resent
  task automatic sec_check_forged(int t, int p, int first, int want[$], longint fill_cycle);
    lmg_channel ch;
    lmg_channel back;
    ch = chan[t][p];
    back = chan[1-t][p];
    if (ch.attack_seq.size() < first + want.size()) begin
      lmg_tb_log::fail($sformatf("%s: %0d flits forged, %0d planned", ch.name, ch.attack_seq.size(), first + want.size()));
    end
    foreach (want[a]) begin
      int seq;
      longint nak_cycle;
      longint resent_cycle;
      seq = ch.attack_seq[first + a];
      if (seq != want[a]) lmg_tb_log::fail($sformatf("%s: forged seq %0d, planned seq %0d", ch.name, seq, want[a]));
      if (ch.attack_cycle[first + a] >= fill_cycle) begin
        lmg_tb_log::fail($sformatf("%s: seq %0d forged in cycle %0d, after the fill in cycle %0d", ch.name, seq,
                                   ch.attack_cycle[first + a], fill_cycle));
      end

      // No NAK while it is held, one after the fill
      nak_cycle = -1;
      foreach (back.log[i]) begin
        if (back.log[i].first_cycle <= ch.attack_cycle[first + a] || back.log[i].header.ack_type != AckNak ||
            int'(back.log[i].header.ack_seq) != seq) continue;
        if (back.log[i].first_cycle < fill_cycle) begin
          lmg_tb_log::fail($sformatf("%s: held seq %0d NAKed in cycle %0d, before the fill", ch.name, seq, back.log[i].first_cycle));
        end
        nak_cycle = back.log[i].second_cycle;
        break;
      end
      if (nak_cycle < 0) lmg_tb_log::fail($sformatf("%s: forged seq %0d never NAKed", ch.name, seq));

      resent_cycle = -1;
      foreach (ch.log[i]) begin
        if (ch.log[i].first_cycle > nak_cycle && ch.log[i].header.data && int'(ch.log[i].header.seq) == seq &&
            !ch.log[i].destroyed) begin
          resent_cycle = ch.log[i].first_cycle;
          break;
        end
      end
      if (resent_cycle < 0) lmg_tb_log::fail($sformatf("%s: forged seq %0d NAKed in cycle %0d but never resent", ch.name, seq, nak_cycle));
      lmg_tb_log::info($sformatf("%s: seq %0d forged in cycle %0d, hole filled in cycle %0d, NAK sent in cycle %0d, resent in cycle %0d",
                                 ch.name, seq, ch.attack_cycle[first + a], fill_cycle, nak_cycle, resent_cycle));
    end
  endtask

  // The receiver of A port 0 counted exactly `forged` tag errors, and caught each destroyed
  // copy by its codewords or its CRC. Every other receiver counted none of these.
  task automatic sec_expect_tag_errors(string name, longint forged);
    logic [31:0] value;
    logic [31:0] count;
    logic [31:0] fec;
    logic [31:0] crc;
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        longint want;
        longint destroyed;
        want = t == TileB && p == 0 ? forged : 0;
        destroyed = chan[1-t][p].destroyed;
        read_counter(t, p, CntTagError, count);
        reg_read(t, sec_reg(p, RegSecTagErrors), value);
        if (longint'(count) != want || longint'(value) != want) begin
          lmg_tb_log::fail($sformatf("%s: tile %s port %0d tag_error %0d, TAG_ERRORS %0d, %0d expected", name, tile_name(t), p,
                                     count, value, want));
        end
        read_counter(t, p, CntFecUncorrectable, fec);
        read_counter(t, p, CntCrcError, crc);
        if (longint'(fec) > destroyed || longint'(crc) > destroyed || longint'(fec) + longint'(crc) < destroyed) begin
          lmg_tb_log::fail($sformatf("%s: tile %s port %0d fec_uncorrectable %0d, crc_error %0d, %0d flits destroyed", name,
                                     tile_name(t), p, fec, crc, destroyed));
        end
      end
    end
  endtask

  // Stop the source of A port 0 until everything is delivered, then restart it at full rate
  task automatic sec_backlog_restart();
    src[TileA][0].gen_remaining = 0;
    wait_drain(100000);
    src[TileA][0].gen_remaining = 1 << 30;
    wait_cycles(200);
  endtask

  // Full-rate traffic from A port 0, with both directions of port 0 logged
  task automatic sec_backlog_start(string name);
    if (!TbCfg.EnableSec) lmg_tb_log::fail($sformatf("%s: needs the security build", name));
    set_channels(16, 0, 1'b0);
    bring_up(1'b0);
    chan[TileA][0].log_enable = 1'b1;
    chan[TileB][0].log_enable = 1'b1;
    configure_traffic(TileA, 0, 1 << 30, 4'hF, 16, 32);
    src[TileA][0].gen_depth = 4;
    wait_cycles(1000);
  endtask

  task automatic sec_backlog_finish(string name, longint forged);
    wait_cycles(500);
    src[TileA][0].gen_remaining = 0;
    wait_drain(100000);
    sec_expect_tag_errors(name, forged);
    corner_no_retrain();
    print_counters(TileA, 0);
    print_counters(TileB, 0);
  endtask

  // Forge the flit right after a hole and one deep in the backlog behind it
  task automatic test_sec_tag_backlog();
    int from;
    int hole;
    int depth;
    longint fill_cycle;
    int want[$];
    sec_backlog_start("sec_tag_backlog");
    from = chan[TileA][0].log.size();
    sec_arm_hole(TileA, 0, 2, 0, SecBacklogForged - 2);
    lmg_tb_log::info($sformatf("sec_tag_backlog: destroying the next new flit on %s twice, forging the flits 1 and %0d behind it",
                               chan[TileA][0].name, SecBacklogForged));
    sec_wait_fill(TileA, 0, from, hole, fill_cycle, depth);
    if (depth <= SecBacklogForged) lmg_tb_log::fail($sformatf("sec_tag_backlog: backlog of %0d flits does not reach the forged flit", depth));
    sec_backlog_finish("sec_tag_backlog", 2);
    want.push_back((hole + 1) & 1023);
    want.push_back((hole + SecBacklogForged) & 1023);
    sec_check_forged(TileA, 0, 0, want, fill_cycle);
    lmg_tb_log::info($sformatf("sec_tag_backlog: hole %0d with %0d flits behind it, seq %0d and %0d forged, NAKed and resent",
                               hole, depth, want[0], want[1]));
    finish_test();
  endtask

  // Switch the transmit key slot of A port 0 while a backlog builds, so that flits of both
  // slots are held behind an old-slot hole
  task automatic test_sec_key_backlog();
    lmg_channel ch;
    logic [255:0] key;
    logic [31:0] salt;
    logic [31:0] value;
    longint start;
    int from;
    int hole;
    int depth;
    int held_old;
    int held_new;
    longint fill_cycle;
    sec_backlog_start("sec_key_backlog");
    ch = chan[TileA][0];
    ch.slot_watch = 1'b1;

    // Load slot 1 at both ends ahead of the hole
    for (int w = 0; w < 8; w++) key[32*w+:32] = test_rng.word();
    salt = test_rng.word();
    sec_wait_tx_free(TileA, 0, 1'b1, 30000);
    sec_write_slot(TileB, 0, SecRxSlot0 + 1, key, salt);
    sec_wait_valid(TileB, 0, SecRxSlot0 + 1);
    sec_write_slot(TileA, 0, SecTxSlot0 + 1, key, salt);
    sec_wait_valid(TileA, 0, SecTxSlot0 + 1);
    ch.load_key(1'b1, key, salt, 1'b0);

    // Switch once 16 old-slot flits are behind the hole
    from = ch.log.size();
    sec_arm_hole(TileA, 0, 0, 0, 0);
    start = cycle;
    while (ch.picked_seq < 0 || ((ch.newest_seq - ch.picked_seq) & 1023) < 16) begin
      if (cycle - start > 2000) lmg_tb_log::fail("sec_key_backlog: no 16 flits behind the hole within 2000 cycles");
      wait_cycles(1);
    end
    lmg_tb_log::info($sformatf("sec_key_backlog: hole %0d, switching %s to slot 1 at seq %0d", ch.picked_seq, ch.name, ch.newest_seq));
    ch.expect_switch(1'b1);
    reg_write(TileA, sec_reg(0, RegSecCtrl), 32'h1);
    ch.switch_written = 1'b1;
    while (ch.switch_armed) begin
      if (cycle - start > 3000) lmg_tb_log::fail("sec_key_backlog: no new data flit under slot 1");
      wait_cycles(1);
    end
    sec_wait_fill(TileA, 0, from, hole, fill_cycle, depth);

    // Both slots held at the fill, the hole itself under the old one
    held_old = sec_backlog(TileA, 0, from, hole, fill_cycle, 0);
    held_new = sec_backlog(TileA, 0, from, hole, fill_cycle, 1);
    lmg_tb_log::info($sformatf("sec_key_backlog: at the fill %0d flits under slot 0 and %0d under slot 1 of %0d held behind hole %0d",
                               held_old, held_new, depth, hole));
    if (held_old < 8 || held_new < 8) lmg_tb_log::fail("sec_key_backlog: fewer than 8 flits of a slot held at the fill");
    if (ch.replays_across == 0) lmg_tb_log::fail("sec_key_backlog: the hole was not resent under the previous slot");
    sec_backlog_finish("sec_key_backlog", 0);
    if (ch.switches_seen != 1) lmg_tb_log::fail($sformatf("sec_key_backlog: %0d slot switches seen, 1 expected", ch.switches_seen));
    reg_read(TileA, sec_reg(0, RegSecStatus), value);
    lmg_tb_log::info($sformatf("sec_key_backlog: %0d flits resent under the previous slot, tile A port 0 STATUS %08h",
                               ch.replays_across, value));
    finish_test();
  endtask

  // Two consecutive forged flits in one drain, then two forged flits one apart in another
  task automatic test_sec_forge_burst();
    int from;
    int hole[2];
    int depth[2];
    longint fill_cycle[2];
    int want[2][$];
    sec_backlog_start("sec_forge_burst");
    for (int k = 0; k < 2; k++) begin
      from = chan[TileA][0].log.size();
      sec_arm_hole(TileA, 0, 2, 8, k);
      lmg_tb_log::info($sformatf("sec_forge_burst: destroying the next new flit on %s twice, forging the flits 9 and %0d behind it",
                                 chan[TileA][0].name, 10 + k));
      sec_wait_fill(TileA, 0, from, hole[k], fill_cycle[k], depth[k]);
      want[k].push_back((hole[k] + 9) & 1023);
      want[k].push_back((hole[k] + 10 + k) & 1023);

      // Start the second hole only once the first backlog is delivered
      if (k == 0) begin
        wait_cycles(300);
        sec_backlog_restart();
      end
    end
    sec_backlog_finish("sec_forge_burst", 4);
    for (int k = 0; k < 2; k++) begin
      sec_check_forged(TileA, 0, 2 * k, want[k], fill_cycle[k]);
      lmg_tb_log::info($sformatf("sec_forge_burst: hole %0d with %0d flits behind it, seq %0d and %0d forged, NAKed and resent",
                                 hole[k], depth[k], want[k][0], want[k][1]));
    end
    finish_test();
  endtask

  // Key slot of the newest logged copy of data sequence seq, or -1
  function automatic int sec_slot_of(int t, int p, int from, int seq);
    for (int i = chan[t][p].log.size() - 1; i >= from; i--) begin
      if (chan[t][p].log[i].header.data && int'(chan[t][p].log[i].header.seq) == seq) return int'(chan[t][p].log[i].header.key_slot);
    end
    return -1;
  endfunction

  // Flits of tile t port p that have left the reorder buffer and wait for their in-order check
  function automatic int sec_under_check(int t, int p);
    return int'(SeqBits'(probe_read[t][p] - probe_release[t][p]));
  endfunction

  // Stage a random key and salt in receive slot `slot`. Taken by a LOAD, they would fail the
  // tag of every later flit under the slot.
  task automatic sec_stage_rx_key(int t, int p, bit slot);
    for (int w = 0; w < 8; w++) reg_write(t, slot_reg(p, SecRxSlot0 + slot, 4 * w), test_rng.word());
    reg_write(t, slot_reg(p, SecRxSlot0 + slot, RegSecSalt), test_rng.word());
  endtask

  // A LOAD of receive slot `slot` of tile t port p must answer PSLVERR and leave the slot valid
  // with nothing pending
  task automatic sec_expect_rx_refused(int t, int p, bit slot, string why);
    logic [31:0] rdata;
    logic [31:0] value;
    bit slverr;
    apb[t].access(1'b1, 16'(slot_reg(p, SecRxSlot0 + slot, RegSecLoad)), 32'h1, 1'b0, rdata, slverr);
    if (!slverr) begin
      lmg_tb_log::fail($sformatf("tile %s port %0d: LOAD of receive slot %0d accepted while %s, PSLVERR expected",
                                 tile_name(t), p, slot, why));
    end
    reg_read(t, slot_reg(p, SecRxSlot0 + slot, RegSecLoad), value);
    if (value[1:0] != 2'b01) begin
      lmg_tb_log::fail($sformatf("tile %s port %0d: receive slot %0d LOAD reads %08h after the refused load",
                                 tile_name(t), p, slot, value));
    end
    sec_loads_refused++;
    lmg_tb_log::info($sformatf("sec_rx_key_refusal: tile %s port %0d LOAD of receive slot %0d refused while %s", tile_name(t), p,
                               slot, why));
  endtask

  // Load a fresh key into receive slot `slot` of B port 0, which must be free, and move A's
  // transmit direction of port 0 onto it
  task automatic sec_rx_reload(bit slot);
    lmg_channel ch;
    logic [255:0] key;
    logic [31:0] salt;
    logic [31:0] rdata;
    bit slverr;
    longint start;
    ch = chan[TileA][0];
    for (int w = 0; w < 8; w++) key[32*w+:32] = test_rng.word();
    salt = test_rng.word();

    // Load the free receive slot
    sec_wait_tx_free(TileA, 0, slot, 30000);
    for (int w = 0; w < 8; w++) begin
      reg_write(TileB, slot_reg(0, SecRxSlot0 + slot, 4 * w), {key[32*w+:8], key[32*w+8+:8], key[32*w+16+:8], key[32*w+24+:8]});
    end
    reg_write(TileB, slot_reg(0, SecRxSlot0 + slot, RegSecSalt), {salt[7:0], salt[15:8], salt[23:16], salt[31:24]});
    apb[TileB].access(1'b1, 16'(slot_reg(0, SecRxSlot0 + slot, RegSecLoad)), 32'h1, 1'b0, rdata, slverr);
    if (slverr) lmg_tb_log::fail($sformatf("sec_rx_key_refusal: LOAD of free receive slot %0d of B port 0 refused", slot));
    sec_wait_valid(TileB, 0, SecRxSlot0 + int'(slot));
    sec_loads++;
    lmg_tb_log::info($sformatf("sec_rx_key_refusal: LOAD of free receive slot %0d of B port 0 accepted", slot));

    // Move the transmitter onto the new key
    sec_write_slot(TileA, 0, SecTxSlot0 + int'(slot), key, salt);
    sec_wait_valid(TileA, 0, SecTxSlot0 + int'(slot));
    ch.load_key(slot, key, salt, 1'b0);
    ch.expect_switch(slot);
    reg_write(TileA, sec_reg(0, RegSecCtrl), 32'(slot));
    ch.switch_written = 1'b1;
    start = cycle;
    while (ch.switch_armed) begin
      if (cycle - start > 3000) lmg_tb_log::fail($sformatf("sec_rx_key_refusal: no new data flit under slot %0d", slot));
      wait_cycles(1);
    end
    wait_cycles(1500);
  endtask

  // One round: the first flit under slot `fresh` is held as a hole, so that B holds only
  // fresh-slot flits in its reorder buffer while the last flit it released is under the other
  // slot. LOADs of both receive slots are then refused. A third LOAD falls in the drain once
  // the hole is filled, with fresh-slot flits under their in-order check.
  task automatic sec_rx_refusal_round(bit fresh);
    lmg_channel ch;
    longint start;
    logic [31:0] seq_reg;
    int from;
    int hole;
    int held;
    int wrong;
    int last_slot;
    int check_cycles;
    int access_cycles;
    int check_most;
    bit done;
    ch = chan[TileA][0];
    from = ch.log.size();

    // Switch with the first fresh-slot flit destroyed until released
    ch.kill_next_under(int'(fresh), 1, -1);
    ch.expect_switch(fresh);
    reg_write(TileA, sec_reg(0, RegSecCtrl), 32'(fresh));
    ch.switch_written = 1'b1;
    start = cycle;
    while (ch.picked_seq < 0) begin
      if (cycle - start > 3000) lmg_tb_log::fail($sformatf("sec_rx_key_refusal: no new data flit under slot %0d", fresh));
      wait_cycles(1);
    end
    hole = ch.picked_seq;
    while (corner_held(TileA, 0, from, hole) < SecBacklogMin) begin
      if (cycle - start > 4000) lmg_tb_log::fail($sformatf("sec_rx_key_refusal: fewer than %0d flits behind hole %0d", SecBacklogMin, hole));
      wait_cycles(2);
    end

    // Wait for B to release every flit ahead of the hole. The flits just before the switch can
    // still be on their way through B when 32 flits are held.
    start = cycle;
    reg_read(TileB, port_reg(0, RegSeq), seq_reg);
    while (int'(seq_reg[25:16]) != hole || sec_under_check(TileB, 0) != 0) begin
      if (cycle - start > 2000) begin
        lmg_tb_log::fail($sformatf("sec_rx_key_refusal: release pointer of B at %0d, %0d under check, not at hole %0d within 2000 cycles",
                                   seq_reg[25:16], sec_under_check(TileB, 0), hole));
      end
      wait_cycles(2);
      reg_read(TileB, port_reg(0, RegSeq), seq_reg);
    end
    lmg_tb_log::info($sformatf("sec_rx_key_refusal: release pointer of B reached hole %0d after %0d cycles", hole, cycle - start));

    // Check that B holds fresh-slot flits only and last released an old-slot flit
    held = $countones(probe_reorder_held[TileB][0]);
    wrong = sec_backlog(TileA, 0, from, hole, cycle, int'(!fresh));
    last_slot = sec_slot_of(TileA, 0, 0, (hole - 1) & 1023);
    reg_read(TileB, port_reg(0, RegSeq), seq_reg);
    lmg_tb_log::info($sformatf("sec_rx_key_refusal: hole %0d under slot %0d, B holds %0d flits, %0d under slot %0d, release pointer %0d, %0d under check, seq %0d under slot %0d",
                               hole, fresh, held, wrong, !fresh, seq_reg[25:16], sec_under_check(TileB, 0), (hole - 1) & 1023, last_slot));
    if (held < SecBacklogMin || wrong != 0 || last_slot != int'(!fresh) || int'(seq_reg[25:16]) != hole ||
        sec_under_check(TileB, 0) != 0) begin
      lmg_tb_log::fail("sec_rx_key_refusal: B does not hold only fresh-slot flits behind the hole with an old-slot flit released last");
    end

    // Refuse both slots while the hole is held
    sec_stage_rx_key(TileB, 0, fresh);
    sec_stage_rx_key(TileB, 0, !fresh);
    sec_expect_rx_refused(TileB, 0, fresh, "flits under it are held in the reorder buffer");
    sec_expect_rx_refused(TileB, 0, !fresh, "it names the last flit released");
    held = $countones(probe_reorder_held[TileB][0]);
    reg_read(TileB, port_reg(0, RegSeq), seq_reg);
    if (held < SecBacklogMin || int'(seq_reg[25:16]) != hole || sec_under_check(TileB, 0) != 0) begin
      lmg_tb_log::fail($sformatf("sec_rx_key_refusal: hole %0d no longer held after the refused loads (%0d flits held, release pointer %0d)",
                                 hole, held, seq_reg[25:16]));
    end

    // Fill the hole and wait for the drain to start
    sec_stage_rx_key(TileB, 0, fresh);
    ch.release_seq(hole);
    start = cycle;
    while (sec_under_check(TileB, 0) == 0) begin
      if (cycle - start > 2000) lmg_tb_log::fail($sformatf("sec_rx_key_refusal: hole %0d not filled within 2000 cycles", hole));
      wait_cycles(1);
    end
    held = $countones(probe_reorder_held[TileB][0]);

    // Refuse the fresh slot during the drain, counting the cycles with flits under it under check
    check_cycles = 0;
    access_cycles = 0;
    check_most = 0;
    done = 1'b0;
    fork
      begin
        sec_expect_rx_refused(TileB, 0, fresh, "flits under it are under their tag check");
        done = 1'b1;
      end
      begin
        while (!done) begin
          int n;
          n = sec_under_check(TileB, 0);
          access_cycles++;
          if (n > 0 && sec_slot_of(TileA, 0, from, int'(probe_release[TileB][0])) == int'(fresh)) check_cycles++;
          if (n > check_most) check_most = n;
          wait_cycles(1);
        end
      end
    join
    lmg_tb_log::info($sformatf("sec_rx_key_refusal: drain of %0d held flits, fresh-slot flits under check in %0d of %0d cycles of the load, at most %0d at once",
                               held, check_cycles, access_cycles, check_most));
    if (check_cycles == 0) lmg_tb_log::fail("sec_rx_key_refusal: no fresh-slot flit under its tag check during the load");
    wait_cycles(1500);
  endtask

  // Refuse LOADs of the receive slots of B port 0 while flits under them are held, under their
  // tag check or last released, then load each slot once it is free
  task automatic test_sec_rx_key_refusal();
    logic [255:0] key;
    logic [31:0] salt;
    logic [31:0] value;
    lmg_channel ch;
    sec_backlog_start("sec_rx_key_refusal");
    ch = chan[TileA][0];
    ch.slot_watch = 1'b1;

    // Keep the held hole from ending in a retrain
    reg_write(TileA, port_reg(0, RegReplay), 32'h00FF_0100);

    // Load slot 1 at both ends
    for (int w = 0; w < 8; w++) key[32*w+:32] = test_rng.word();
    salt = test_rng.word();
    sec_write_slot(TileB, 0, SecRxSlot0 + 1, key, salt);
    sec_wait_valid(TileB, 0, SecRxSlot0 + 1);
    sec_write_slot(TileA, 0, SecTxSlot0 + 1, key, salt);
    sec_wait_valid(TileA, 0, SecTxSlot0 + 1);
    ch.load_key(1'b1, key, salt, 1'b0);

    // Refuse each slot in each role, with the original keys still in use afterwards
    lmg_tb_log::info("sec_rx_key_refusal: round 1, slot 1 held behind a hole, slot 0 released last");
    sec_rx_refusal_round(1'b1);
    lmg_tb_log::info("sec_rx_key_refusal: round 2, slot 0 held behind a hole, slot 1 released last");
    sec_rx_refusal_round(1'b0);

    // Load each slot once it is free and send under the new key
    sec_rx_reload(1'b1);
    sec_rx_reload(1'b0);

    src[TileA][0].gen_remaining = 0;
    wait_drain(100000);
    sec_expect_tag_errors("sec_rx_key_refusal", 0);
    corner_no_retrain();
    if (ch.switches_seen != 4) lmg_tb_log::fail($sformatf("sec_rx_key_refusal: %0d slot switches seen, 4 expected", ch.switches_seen));
    reg_read(TileB, sec_reg(0, RegSecStatus), value);
    lmg_tb_log::info($sformatf("sec_rx_key_refusal: %0d loads refused, %0d flits destroyed, B port 0 STATUS %08h", sec_loads_refused,
                               ch.destroyed, value));
    print_counters(TileB, 0);
    finish_test();
  endtask
