// Constrained-random regression

  import lmg_tb_random::*;

  localparam int RandomDrainCycles = 400000;
  localparam int RandomCounters = 8;
  localparam lmg_counter_e CntRandom[RandomCounters] = '{CntReplay, CntNakSent, CntTimerExpiry, CntGoBackN, CntRetrain,
                                            CntFecCorrected, CntCrcError, CntFecUncorrectable};

  // Give every agent the streams that +seed=run_seed gives it at start-up
  task automatic random_reseed(int unsigned run_seed);
    seed = longint'(run_seed);
    test_rng = new(seed);
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        src[t][p].rng = new(seed * 1000 + longint'(t * 10 + p));
        snk[t][p].rng = new(seed * 2000 + longint'(t * 10 + p));
        chan[t][p].reseed(seed * 3000 + longint'(t * 10 + p));
      end
    end
    for (int p = 0; p < NumPorts; p++) accel[p].rng = new(seed * 4000 + longint'(p));
  endtask

  function automatic logic [31:0] random_ctrl(lmg_random_cfg cfg, int t);
    return cfg.reduction && t == TileB ? CtrlEngine | CtrlEnable : CtrlEnable;
  endfunction

  // Arm a residue error on stage 0 of a random lane of the next issued beat
  task automatic random_inject(ref int arms);
    reg_write(TileB, RedBase + RegRedInject, 32'h8000_0000 | 32'(test_rng.range(0, 31)));
    arms++;
  endtask

  task automatic random_fault_check(string what, bit enabled, longint seen);
    lmg_tb_log::info($sformatf("random_regress: %s %0s, %0d events", what, enabled ? "enabled" : "off", seen));
    if (enabled && seen == 0) lmg_tb_log::fail($sformatf("random_regress: %s enabled but never happened", what));
  endtask

  // Count the events of each fault kind over every channel
  function automatic void random_fault_counts(lmg_random_cfg cfg, output bit kind_on[7], output longint kind_seen[7]);
    kind_on = '{default: 1'b0};
    kind_seen = '{default: 0};
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        kind_on[0] |= cfg.fault[t][p].use_loss;
        kind_on[1] |= cfg.fault[t][p].use_flip;
        kind_on[2] |= cfg.fault[t][p].use_bit_flip;
        kind_on[3] |= cfg.fault[t][p].use_burst;
        kind_on[4] |= cfg.fault[t][p].use_drop;
        kind_on[5] |= cfg.fault[t][p].use_bubble;
        kind_on[6] |= cfg.fault[t][p].lock_loss;
        kind_seen[0] += chan[t][p].destroyed;
        kind_seen[1] += chan[t][p].flipped;
        kind_seen[2] += chan[t][p].bit_flips;
        kind_seen[3] += chan[t][p].bursts;
        kind_seen[4] += chan[t][p].drops;
        kind_seen[5] += chan[t][p].bubbles;
        kind_seen[6] += cfg.fault[t][p].lock_loss ? 1 : 0;
      end
    end
  endfunction

  // A short run can end before a rare fault fires, so the faults stay on until each has.
  // A forced lock loss started at the mid-run events must also run its whole 300 cycles,
  // because clearing the faults cancels it and the run can drain before it starts.
  task automatic random_wait_faults(lmg_random_cfg cfg);
    bit kind_on[7];
    longint kind_seen[7];
    longint start;
    start = cycle;
    forever begin
      bit missing;
      random_fault_counts(cfg, kind_on, kind_seen);
      missing = 1'b0;
      foreach (kind_on[k]) if (kind_on[k] && kind_seen[k] == 0) missing = 1'b1;
      for (int t = 0; t < NumTiles; t++) for (int p = 0; p < NumPorts; p++) if (chan[t][p].corrupt_left > 0) missing = 1'b1;
      if (!missing || cycle - start > 40000) break;
      wait_cycles(64);
    end
    if (cycle != start) lmg_tb_log::info($sformatf("random_regress: faults kept on %0d cycles after the drain", cycle - start));
  endtask

  task automatic test_random_regress(int unsigned run_seed);
    lmg_random_cfg cfg;
    lmg_red_ctx_cfg list[$];
    longint want_messages;
    longint accepted;
    longint total[NumTiles][RandomCounters];
    longint kind_seen[7];
    bit kind_on[7];
    int arms;
    logic [31:0] value;
    string line;

    // Draw and print the configuration
    random_reseed(run_seed);
    cfg = new();
    if ($value$plusargs("random_draw_state=%s", cfg.draw_state)) begin
      if (cfg.draw_state.len() != 33 || cfg.draw_state[0] != "R") begin
        lmg_tb_log::fail($sformatf("random_regress: +random_draw_state=%s is not a process RNG state", cfg.draw_state));
      end
    end
    cfg.draw(run_seed, TbCfg.EnableReduction);
    lmg_tb_log::info($sformatf("random_regress: seed %0d, configuration drawn", run_seed));
    cfg.print("random_regress");

    // Set up the lines while the links are down, then bring them up
    for (int t = 0; t < NumTiles; t++) for (int p = 0; p < NumPorts; p++) cfg.fault[t][p].configure(chan[t][p]);
    if (cfg.reduction) red_bring_up();
    else bring_up(1'b0);

    // Apply weights, stream knobs and faults
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        reg_write(t, port_reg(p, RegVcWeight), 32'(cfg.traffic[t][p].vc_weight));
        cfg.traffic[t][p].apply(src[t][p], snk[t][p]);
        cfg.fault[t][p].apply_faults(chan[t][p]);
      end
    end

    // Start the collectives, with the first residue error armed before any beat issues
    arms = 0;
    if (cfg.reduction) begin
      cfg.red.build(list);
      for (int p = 0; p < NumPorts; p++) accel[p].depth = int'(cfg.red.accel_depth);
      if (cfg.red.residue_injections > 0) random_inject(arms);
      red_program(list, '1, longint'(cfg.red.rank0_delay));
    end

    // Start the data traffic
    want_messages = 0;
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        cfg.traffic[t][p].start(src[t][p]);
        want_messages += longint'(cfg.traffic[t][p].messages);
      end
    end
    lmg_tb_log::info($sformatf("random_regress: %0d data messages and %0d reduction chunks started", want_messages,
                               total_chunks(list)));

    // Mid-run events
    wait_cycles(int'(cfg.event_cycles));
    if (cfg.stall) begin
      lmg_tb_log::info($sformatf("random_regress: holding m_vc_ready[%0d] low at tile %s port %0d", cfg.stall_vc,
                                 tile_name(int'(cfg.stall_tile)), cfg.stall_port));
      snk[cfg.stall_tile][cfg.stall_port].vc_force_low = 4'(1 << cfg.stall_vc);
    end
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (cfg.fault[t][p].lock_loss) begin
          lmg_tb_log::info($sformatf("random_regress: corrupting every lane of %s for 300 cycles", chan[t][p].name));
          chan[t][p].corrupt_left = 300;
        end
      end
    end
    if (cfg.retrain) begin
      lmg_tb_log::info($sformatf("random_regress: software retrain of tile %s port %0d", tile_name(int'(cfg.retrain_tile)),
                                 cfg.retrain_port));
      reg_write(int'(cfg.retrain_tile), port_reg(int'(cfg.retrain_port), RegPortCtrl),
                random_ctrl(cfg, int'(cfg.retrain_tile)) | CtrlRetrain);
    end
    if (cfg.reduction && cfg.red.residue_injections > 1) begin
      reg_read(TileB, RedBase + RegRedInject, value);
      if (!value[31] && red.outstanding() > 0) random_inject(arms);
    end
    if (cfg.stall) begin
      wait_cycles(int'(cfg.stall_cycles));
      snk[cfg.stall_tile][cfg.stall_port].vc_force_low = '0;
      lmg_tb_log::info("random_regress: m_vc_ready released");
    end

    // Drain under faults, and keep them on until every drawn kind has happened at least once
    wait_drain(RandomDrainCycles);
    random_wait_faults(cfg);
    clear_all_faults();
    wait_links('1, 60000);

    // Every message and every result arrived, checked by the scoreboard and the model
    // Sources also carry the accelerators' contributions, so those are taken off
    accepted = 0;
    for (int t = 0; t < NumTiles; t++) for (int p = 0; p < NumPorts; p++) accepted += src[t][p].accepted_msgs;
    for (int p = 0; p < NumPorts; p++) accepted -= accel[p].sent;
    lmg_tb_log::info($sformatf("random_regress: %0d of %0d messages accepted, %0d delivered exactly, %0d results checked",
                               accepted, want_messages, sb.delivered, red.results_checked));
    if (want_messages == 0 || accepted != want_messages || sb.delivered != want_messages) begin
      lmg_tb_log::fail("random_regress: not every message was accepted and delivered");
    end
    if (sb.lost != 0 || sb.truncated != 0) lmg_tb_log::fail("random_regress: messages lost without a reset");

    // Cuts and over-long tails at every s_axis, as the sources predict them
    begin
      longint framing_total;
      longint overlength_total;
      framing_total = 0;
      overlength_total = 0;
      for (int t = 0; t < NumTiles; t++) begin
        for (int p = 0; p < NumPorts; p++) begin
          framing_total += longint'(src[t][p].framing_predicted);
          overlength_total += longint'(src[t][p].overlength_predicted);
        end
      end
      lmg_tb_log::info($sformatf("random_regress: %0d framing errors and %0d over-long messages expected at s_axis",
                                 framing_total, overlength_total));
    end
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        logic [31:0] framing;
        logic [31:0] overlength;
        read_counter(t, p, CntFramingError, framing);
        read_counter(t, p, CntOverlength, overlength);
        if (framing != 32'(src[t][p].framing_predicted) || overlength != 32'(src[t][p].overlength_predicted)) begin
          lmg_tb_log::fail($sformatf("random_regress: tile %s port %0d framing_error %0d overlength %0d, expected %0d and %0d",
                                     tile_name(t), p, framing, overlength, src[t][p].framing_predicted,
                                     src[t][p].overlength_predicted));
        end
      end
    end
    if (cfg.reduction) begin
      if (red.results_checked != total_chunks(list) * NumPorts) begin
        lmg_tb_log::fail($sformatf("random_regress: %0d results checked, expected %0d", red.results_checked,
                                   total_chunks(list) * NumPorts));
      end
      red_check_counters(total_chunks(list));
      reg_read(TileB, RedBase + RegRedInject, value);
      if (value[31]) arms--;
      reg_read(TileB, RedBase + RegRedResidues, value);
      lmg_tb_log::info($sformatf("random_regress: %0d residue errors consumed, RESIDUES %0d", arms, value));
      if (value != 32'(arms)) lmg_tb_log::fail("random_regress: RESIDUES does not match the armed errors that issued");
    end

    // Every kind of fault that was drawn happened
    random_fault_counts(cfg, kind_on, kind_seen);
    random_fault_check("flit loss", kind_on[0], kind_seen[0]);
    random_fault_check("single flips per flit", kind_on[1], kind_seen[1]);
    random_fault_check("lane bit flips", kind_on[2], kind_seen[2]);
    random_fault_check("lane bursts", kind_on[3], kind_seen[3]);
    random_fault_check("dropped lane words", kind_on[4], kind_seen[4]);
    random_fault_check("bubbles", kind_on[5], kind_seen[5]);

    // The tiles saw them: replays for lost data flits, corrections, retrains
    for (int t = 0; t < NumTiles; t++) begin
      line = $sformatf("random_regress: tile %s", tile_name(t));
      foreach (CntRandom[i]) begin
        sum_counter(t, CntRandom[i], total[t][i]);
        line = {line, $sformatf(" %s=%0d", CntRandom[i].name(), total[t][i])};
      end
      lmg_tb_log::info(line);
    end
    begin
      longint lost_data;
      lost_data = 0;
      for (int t = 0; t < NumTiles; t++) for (int p = 0; p < NumPorts; p++) lost_data += chan[t][p].destroyed_data;
      if (lost_data > 0 && total[TileA][0] + total[TileB][0] == 0) begin
        lmg_tb_log::fail($sformatf("random_regress: %0d data flits destroyed but no replay counted", lost_data));
      end
      if (kind_seen[1] > 0 && total[TileA][5] + total[TileB][5] == 0) begin
        lmg_tb_log::fail("random_regress: single-bit flips but no FEC correction counted");
      end
    end
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (cfg.fault[t][p].lock_loss) begin
          read_counter(1 - t, p, CntRetrain, value);
          if (value == 0) lmg_tb_log::fail($sformatf("random_regress: lanes of %s corrupted but tile %s port %0d counted no retrain",
                                                     chan[t][p].name, tile_name(1 - t), p));
        end
      end
    end
    if (cfg.retrain) begin
      read_counter(int'(cfg.retrain_tile), int'(cfg.retrain_port), CntRetrain, value);
      if (value == 0) lmg_tb_log::fail("random_regress: software retrain not counted");
    end
    finish_test();
  endtask
