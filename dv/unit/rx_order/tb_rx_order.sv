// Receive ordering unit testbench

module tb_rx_order;
  import lmg_pkg::*;

  parameter int unsigned BufferGranules = 2048;
  parameter bit Sec = 1'b0;
  localparam int NearFull = int'(BufferGranules) * 15 / 16;
  localparam int unsigned HeaderDelay = 24;
  localparam int unsigned MaxMessages = 200000;
  localparam int unsigned LatencyBudget = 5;
  // Add the registered verdict and plaintext of the in-order stage model
  localparam int unsigned StageLatency = Sec ? 1 : 0;
  localparam int unsigned StallLimit = 30000;
  localparam int unsigned CycleLimit = 2000000;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Design under test
  lmg_rx_flit_t                      rx_flit;
  lmg_link_ctl_t                     link;
  lmg_port_ctrl_t                    ctrl;
  lmg_rx_adv_t                       adv;
  logic                              nak_taken;
  lmg_axis_req_t                     m_axis_req;
  lmg_axis_rsp_t                     m_axis_rsp;
  logic           [      NumVcs-1:0] m_vc_ready;
  lmg_granule_t   [SlotsPerHalf-1:0] red_granules;
  logic           [     SeqBits-1:0] release_seq;
  logic           [     SeqBits-1:0] top_seq;
  logic           [             1:0] stage_ready;
  logic                              stage_valid;
  lmg_body_t                         stage_body;
  logic                              verdict_pass;
  logic                              plain_valid;
  lmg_body_t                         plain_body;
  logic                              flit_received;
  logic                              duplicate;
  logic                              out_of_window;
  logic                              nak_sent;
  logic                              lost_message;

  lmg_rx_order #(
    .BufferGranules(BufferGranules),
    .Sec           (Sec)
  ) dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .rx_flit      (rx_flit),
    .link         (link),
    .ctrl         (ctrl),
    .adv          (adv),
    .nak_taken    (nak_taken),
    .m_axis_req   (m_axis_req),
    .m_axis_rsp   (m_axis_rsp),
    .m_vc_ready   (m_vc_ready),
    .red_granules (red_granules),
    .release_seq  (release_seq),
    .stage_ready  (stage_ready),
    .stage_valid  (stage_valid),
    .stage_body   (stage_body),
    .verdict_pass (verdict_pass),
    .plain_valid  (plain_valid),
    .plain_body   (plain_body),
    .peek_seq     ('0),
    .peek_held    (),
    .peek_slot    (),
    .next_valid   (),
    .next_slot    (),
    .held_slots   (),
    .flit_received(flit_received),
    .duplicate    (duplicate),
    .out_of_window(out_of_window),
    .nak_sent     (nak_sent),
    .lost_message (lost_message)
  );

  assign top_seq = dut.u_reorder.top_q;

  // In-order stage model. Without Sec it passes every flit on at once with a constant pass, as a
  // build without security does. With Sec it answers one cycle after each presentation, as the
  // security stage does, with random stalls and tag failures in the tag-failure phases.
  localparam bit StageRegistered = Sec;
  int         fail_permille = 0;
  int         stall_permille = 0;
  logic       stage_check_q;
  logic       stage_pass_q;
  lmg_body_t  stage_body_q;
  int         tag_fails = 0;
  int         renaks = 0;
  int         renak_cancels = 0;
  bit         renak_due[int];

  // A stall refuses both key slots or, as a key-slot mismatch in the security stage does, only
  // one of them
  always @(negedge clk) begin
    if (StageRegistered && (($urandom % 1000) < stall_permille)) begin
      stage_ready = 2'(1 + ($urandom % 3)) ^ 2'b11;
    end else begin
      stage_ready = 2'b11;
    end
  end

  // Count presentations on consecutive cycles, failed verdicts that discard the presentation
  // behind them, and refusals of the key slot of a held flit at read right behind a presentation
  int   back_to_back = 0;
  int   discards = 0;
  int   burst_refusals = 0;
  logic stage_valid_q = 1'b0;

  always @(posedge clk) begin
    if (rst_n && !link.reinit && StageRegistered) begin
      if (stage_valid && stage_valid_q) back_to_back++;
      if (dut.u_reorder.discard) discards++;
      if (dut.u_reorder.present_q && dut.u_reorder.read_held
          && !stage_ready[dut.u_reorder.read_slot]) burst_refusals++;
    end
    stage_valid_q <= stage_valid;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_check_q <= 1'b0;
      stage_pass_q  <= 1'b0;
    end else if (link.reinit) begin
      stage_check_q <= 1'b0;
      stage_pass_q  <= 1'b0;
    end else begin
      stage_check_q <= stage_valid;
      stage_pass_q  <= !(stage_valid && (($urandom % 1000) < fail_permille));
      stage_body_q  <= stage_body;
    end
  end

  assign verdict_pass = StageRegistered ? stage_pass_q : 1'b1;
  assign plain_valid  = StageRegistered ? (stage_check_q && stage_pass_q) : stage_valid;
  assign plain_body   = StageRegistered ? stage_body_q : stage_body;

  // Every failed flit is NAKed again, unless a copy of it arrives first
  always @(posedge clk) begin
    if (rst_n && !link.reinit) begin
      if (dut.u_reorder.fail) begin
        tag_fails++;
        renak_due[int'(release_seq)] = 1'b1;
      end
      if (dut.u_reorder.renak_arriving) begin
        renak_cancels++;
        renak_due.delete(int'(release_seq));
      end else if (dut.u_reorder.nak_cancel && renak_due.exists(int'(dut.u_reorder.nak_seq_q))) begin
        renak_cancels++;
        renak_due.delete(int'(dut.u_reorder.nak_seq_q));
      end else if (adv.nak_valid && nak_taken && renak_due.exists(int'(adv.nak_seq))) begin
        renaks++;
        renak_due.delete(int'(adv.nak_seq));
      end
    end
  end

  // Message store
  int msg_len[MaxMessages];
  int msg_vc[MaxMessages];
  int msg_sent_cycle[MaxMessages];
  int msg_last_slot[MaxMessages];
  bit msg_cut[MaxMessages];
  int msg_mark[MaxMessages];
  int next_id = 0;
  int txq[NumVcs][$];
  int expq[NumVcs][$];
  int lossy_upto[NumVcs];

  // Reference of the lost-message count. A message whose start the receiver took in a link life
  // and that it never delivers was dropped by the re-initialization that ended the life, and
  // must give exactly one lost_message pulse.
  int life = 0;
  int start_life[MaxMessages];
  bit msg_done[MaxMessages];
  bit start_released[MaxMessages];
  bit end_released[MaxMessages];
  bit model_taken[1024];
  logic [FlitBits-1:0] model_flit[1024];
  logic [SeqBits-1:0] model_release;
  logic [SeqBits-1:0] model_verdict;
  logic [NumVcs-1:0] buffer_empty;

  function automatic logic [GranuleBits-1:0] granule_value(int id, int k);
    logic [           31:0] h;
    logic [GranuleBits-1:0] g;
    h = (32'(id) * 32'h9E37_79B1) ^ (32'(k) * 32'h85EB_CA77) ^ 32'h1234_5678;
    for (int w = 0; w < 4; w++) begin
      h           = h ^ (h >> 15);
      h           = h * 32'h2C1B_3C6D;
      h           = h ^ (h >> 12);
      g[32*w+:32] = h;
    end
    g[31:0]  = 32'(id);
    g[39:32] = 8'(k);
    return g;
  endfunction

  // Sender state, written from the link rules
  logic [  FlitBits-1:0] replay_store        [  1024];
  logic [   SeqBits-1:0] next_seq;
  logic [   SeqBits-1:0] ack;
  logic [CreditBits-1:0] sent                [NumVcs];
  logic [CreditBits-1:0] limit               [NumVcs];
  int                    resendq             [     $];
  int                    timer;
  bit                    cur_open;
  int                    cur_id;
  int                    cur_k;
  int                    send_rr;
  int                    hold_off;
  int                    replay_period = 240;
  int                    burst_start = 0;
  int                    burst_left = 0;
  int                    nak_count           [  1024];
  bit                    burst_lost          [  1024];

  // Header return path through the local transmitter
  typedef struct {
    int                    due;
    logic [SeqBits-1:0]    ack_seq;
    bit                    nak_valid;
    logic [SeqBits-1:0]    nak_seq;
    int                    vc;
    logic [CreditBits-1:0] limit;
  } header_t;
  header_t header_line              [     $];
  int      header_rr;
  bit      ignore_naks = 1'b0;

  // Directed hole: the next new data flit is lost, and the flits behind it are held
  int      hole_state = 0;
  int      hole_behind = 0;
  int      hole_target = 0;
  int      hole_targets[$];
  int      hole_expected = 0;
  int      hole_first_id = 0;
  int      random_reinits = 0;
  int      life_flits = 0;

  // Test control and statistics
  int      cycle = 0;
  int      phase = 0;
  bit      engine = 1'b0;
  int      loss_permille = 0;
  int      header_loss_permille = 0;
  int      dup_permille = 0;
  int      oow_permille = 0;
  int      bad_permille = 0;
  int      bubble_permille = 0;
  int      cut_permille = 0;
  int      cut_delivered = 0;
  int      cut_by_mode              [     3] = '{0, 0, 0};
  bit      mark_pending = 1'b0;
  int      mark_vc = 0;
  int      idle_permille = 0;
  bit      backpressure = 1'b0;
  int      phase_target = 0;
  int      generated_in_phase = 0;
  int      delivered = 0;
  int      delivered_red = 0;
  int      lost_seen = 0;
  int      last_progress = 0;
  int      injected_dup = 0;
  int      injected_oow = 0;
  int      count_dup = 0;
  int      count_oow = 0;
  int      count_nak = 0;
  int      count_received = 0;
  int      count_lost = 0;
  int      flits_sent = 0;
  int      resends = 0;
  int      lat_min                  [     2] = '{1000, 1000};
  int      lat_max                  [     2] = '{0, 0};
  int      lat_count                [     2] = '{0, 0};
  int      vc_run                   [NumVcs];

  // Start a message on a VC with credit
  function automatic bit credit_ok(int v);
    logic [CreditBits-1:0] room;
    if (engine && (v == int'(VcReduction))) return 1'b1;
    room = limit[v] - sent[v];
    return (room >= CreditBits'(MaxMsgGranules)) && (room <= CreditBits'(BufferGranules));
  endfunction

  function automatic bit build_flit(output logic [FlitBits-1:0] data);
    lmg_flit_t flit;
    int        used;
    int        v;
    bit        found;
    flit = '0;
    used = 0;

    // Send a cut mark left over from the last flit, alone
    if (mark_pending) begin
      flit.cut.valid = 1'b1;
      flit.cut.vc    = lmg_vc_e'(mark_vc);
      mark_pending   = 1'b0;
      data           = flit;
      return 1'b1;
    end
    for (int s = 0; s < NumSlots; s++) begin
      if (!cur_open) begin
        found = 1'b0;
        for (int n = 0; n < NumVcs; n++) begin
          v = (send_rr + n) % NumVcs;
          if (!found && (txq[v].size() > 0) && credit_ok(v)) begin
            found    = 1'b1;
            cur_id   = txq[v].pop_front();
            cur_k    = 0;
            cur_open = 1'b1;

            // Cut a message short. Mode 0 leaves it to the next start on its VC, mode 1 marks
            // the cut in the flit of the last granule and mode 2 in the next flit.
            if ((msg_len[cur_id] > 1) && chance(cut_permille) && !(engine && (v == int'(VcReduction))))
            begin
              msg_cut[cur_id]  = 1'b1;
              msg_len[cur_id]  = 1 + ($urandom % (msg_len[cur_id] - 1));
              msg_mark[cur_id] = $urandom % 3;
              if ((msg_mark[cur_id] == 0) && (txq[v].size() == 0)) begin
                msg_mark[cur_id] = 1 + ($urandom % 2);
              end
            end
            expq[v].push_back(cur_id);
            send_rr = (v + 1) % NumVcs;
          end
        end
        if (!found) break;
      end
      v                  = msg_vc[cur_id];
      flit.desc[s].valid = 1'b1;
      flit.desc[s].vc    = lmg_vc_e'(v);
      flit.desc[s].som   = cur_k == 0;
      flit.desc[s].eom   = (cur_k == msg_len[cur_id] - 1) && !msg_cut[cur_id];
      if (s < SlotsPerHalf) begin
        flit.slots_low[s] = granule_value(cur_id, cur_k);
      end else begin
        flit.slots_high[s-SlotsPerHalf] = granule_value(cur_id, cur_k);
      end
      if (cur_k == 0) begin
        msg_sent_cycle[cur_id] = cycle;
      end
      if (!(engine && (v == int'(VcReduction)))) begin
        sent[v] = sent[v] + 1'b1;
      end
      cur_k++;
      used++;
      if (cur_k == msg_len[cur_id]) begin
        msg_last_slot[cur_id] = s;
        cur_open              = 1'b0;

        // A marked cut ends the flit
        if (msg_cut[cur_id] && (msg_mark[cur_id] == 1)) begin
          flit.cut.valid = 1'b1;
          flit.cut.vc    = lmg_vc_e'(v);
          break;
        end
        if (msg_cut[cur_id] && (msg_mark[cur_id] == 2)) begin
          mark_pending = 1'b1;
          mark_vc      = v;
          break;
        end
      end
    end
    data = flit;
    return used != 0;
  endfunction

  function automatic logic [FlitBits-1:0] with_header(logic [FlitBits-1:0] body,
                                                      logic [SeqBits-1:0] seq, bit is_data);
    lmg_flit_t flit;
    flit             = body;
    flit.header      = '0;
    flit.header.seq  = seq;
    flit.header.data = is_data;
    return flit;
  endfunction

  function automatic bit chance(int permille);
    return ($urandom % 1000) < permille;
  endfunction

  // Generate messages for the current phase
  bit long_messages = 1'b0;

  function automatic int random_length();
    int r;
    if (long_messages) return 24 + ($urandom % 9);
    r = $urandom % 10;
    if (r < 3) return 1 + ($urandom % 4);
    if (r < 7) return 5 + ($urandom % 12);
    return 17 + ($urandom % 16);
  endfunction

  function automatic void top_up();
    for (int v = 0; v < NumVcs; v++) begin
      while ((txq[v].size() < 4) && (generated_in_phase < phase_target)) begin
        msg_len[next_id]        = random_length();
        msg_vc[next_id]         = v;
        msg_sent_cycle[next_id] = -1;
        msg_cut[next_id]        = 1'b0;
        txq[v].push_back(next_id);
        next_id++;
        generated_in_phase++;
      end
    end
  endfunction

  // Apply headers that have crossed the channel
  function automatic void apply_headers();
    header_t               h;
    logic    [SeqBits-1:0] outstanding;
    while ((header_line.size() > 0) && (header_line[0].due <= cycle)) begin
      h           = header_line.pop_front();
      outstanding = next_seq - ack;
      if (((h.ack_seq - ack) <= outstanding) && (h.ack_seq != ack)) begin
        ack   = h.ack_seq;
        timer = 0;
      end
      if (h.nak_valid && !ignore_naks && ((h.nak_seq - ack) < (next_seq - ack))) begin
        resendq.push_back(int'(h.nak_seq));
      end
      limit[h.vc] = h.limit;
    end
  endfunction

  // Send one header back per flit slot, taking the offered NAK
  function automatic void send_header();
    header_t h;
    h.due       = cycle + HeaderDelay;
    h.ack_seq   = adv.ack_seq;
    h.nak_valid = adv.nak_valid;
    h.nak_seq   = adv.nak_seq;
    h.vc        = header_rr;
    h.limit     = adv.credit_limit[header_rr];
    header_rr   = (header_rr + 1) % NumVcs;
    nak_taken   = adv.nak_valid;
    if (adv.nak_valid) begin
      nak_count[adv.nak_seq]++;
    end
    if (!chance(header_loss_permille)) begin
      header_line.push_back(h);
    end
  endfunction

  // Pick and drive one flit
  function automatic void send_flit();
    logic [FlitBits-1:0] body;
    logic [FlitBits-1:0] data;
    logic [ SeqBits-1:0] seq;
    bit                  is_data;
    bit                  picked;

    // Injected duplicates, out-of-window and bad flits
    if (chance(dup_permille)) begin
      seq     = release_seq - SeqBits'(1 + ($urandom % 50));
      rx_flit = '{valid: 1'b1, good: 1'b1, data: with_header(replay_store[seq], seq, 1'b1)};
      injected_dup++;
      return;
    end
    if (chance(oow_permille)) begin
      seq     = release_seq + SeqBits'(WindowFlits + ($urandom % 512));
      body    = replay_store[SeqBits'($urandom%1024)];
      rx_flit = '{valid: 1'b1, good: 1'b1, data: with_header(body, seq, 1'b1)};
      injected_oow++;
      return;
    end
    if (chance(bad_permille)) begin
      rx_flit = '{valid: 1'b1, good: 1'b0, data: {64{$urandom}}};
      return;
    end

    // Replay a NAKed flit, else a new data flit, else a null flit
    picked = 1'b0;
    while (!picked && (resendq.size() > 0)) begin
      seq = SeqBits'(resendq.pop_front());
      if ((seq - ack) < (next_seq - ack)) begin
        picked  = 1'b1;
        is_data = 1'b1;
        data    = replay_store[seq];
        resends++;
      end
    end
    if (!picked && ((next_seq - ack) < SeqBits'(WindowFlits)) && !chance(
        idle_permille
      ) && build_flit(
        body
      )) begin
      picked                 = 1'b1;
      is_data                = 1'b1;
      seq                    = next_seq;
      data                   = with_header(body, seq, 1'b1);
      replay_store[next_seq] = data;
      next_seq               = next_seq + 1'b1;
      flits_sent++;
      if (hole_state == 1) begin
        hole_state  = 2;
        hole_behind = 0;
        rx_flit     = '{valid: 1'b1, good: 1'b0, data: data};
        return;
      end
      if (hole_state == 2) hole_behind++;
      life_flits++;
    end
    if (!picked) begin
      is_data = 1'b0;
      data    = with_header('0, next_seq, 1'b0);
    end

    // Destroy a burst of consecutive flits
    if ((burst_left > 0) && (cycle >= burst_start)) begin
      burst_left--;
      if (is_data) begin
        burst_lost[seq] = 1'b1;
      end
      rx_flit = '{valid: 1'b1, good: 1'b0, data: data};
      return;
    end

    // Lose it in the channel
    if (chance(loss_permille)) begin
      rx_flit = '{valid: 1'b1, good: 1'b0, data: data};
    end else begin
      rx_flit = '{valid: 1'b1, good: 1'b1, data: data};
    end
  endfunction

  // Go back to the ACK point when the replay timer runs out
  function automatic void run_timer();
    if (next_seq == ack) begin
      timer = 0;
      return;
    end
    timer++;
    if (timer > replay_period) begin
      timer = 0;
      resendq.delete();
      for (logic [SeqBits-1:0] s = ack; s != next_seq; s++) begin
        resendq.push_back(int'(s));
      end
    end
  endfunction

  // Randomize m_axis backpressure
  function automatic void drive_backpressure();
    for (int v = 0; v < NumVcs; v++) begin
      if (vc_run[v] > 0) begin
        vc_run[v]--;
      end else if (!backpressure) begin
        m_vc_ready[v] = 1'b1;
      end else begin
        m_vc_ready[v] = chance(650);
        vc_run[v]     = chance(50) ? 400 + ($urandom % 800) : 1 + ($urandom % 60);
      end
    end
    m_axis_rsp.tready = !backpressure || chance(700);
  endfunction

  // Restart the link after a peer reset
  function automatic void reinit_sender();
    for (int v = 0; v < NumVcs; v++) begin
      lossy_upto[v] = (expq[v].size() > 0) ? expq[v][$] : -1;
      sent[v]       = '0;
      limit[v]      = '0;
    end
    cur_open = 1'b0;
    mark_pending = 1'b0;
    life_flits = 0;
    next_seq = '0;
    ack      = '0;
    timer    = 0;
    resendq.delete();
    header_line.delete();
  endfunction

  // Note where the receive path held flits when a re-initialization starts
  int reinit_total = 0;
  int reinit_held = 0;
  int reinit_busy = 0;

  function automatic void note_reinit();
    reinit_total++;
    if (dut.u_reorder.held_q != '0) reinit_held++;
    if (dut.stage_valid || dut.check_q || (dut.commit_q != '0)) reinit_busy++;
    life++;
  endfunction

  // Predict the loss from where each message lies, with the receive path idle: every message
  // whose start was taken and whose end was not released to the unpacker is lost. Only messages
  // of this phase are looked at, since it has no cut messages, which end without an end bit.
  function automatic void check_hole();
    int predicted;
    int held_starts;
    int model_held;
    predicted   = 0;
    held_starts = 0;
    for (int id = hole_first_id; id < next_id; id++) begin
      if ((start_life[id] == life) && !end_released[id]) begin
        predicted++;
        if (!start_released[id]) held_starts++;
      end
    end
    $display("[%0d] hole of %0d flits: %0d flits held, %0d messages lost, %0d of them with the start held",
             cycle, hole_target, $countones(dut.u_reorder.held_q), predicted, held_starts);
    if (model_release != release_seq) begin
      $fatal(1, "release %0d at the re-initialization, expected %0d", release_seq, model_release);
    end

    // Check that the flits taken and not released are exactly those in the reorder RAM
    model_held = 0;
    for (int q = 0; q < 1024; q++) begin
      if (model_taken[q]) begin
        model_held++;
        if ((SeqBits'(q) - model_release) >= SeqBits'(WindowFlits) ||
            !dut.u_reorder.held_q[q % WindowFlits]) begin
          $fatal(1, "sequence %0d taken and not released, but not held in the reorder RAM", q);
        end
      end
    end
    if (model_held != $countones(dut.u_reorder.held_q)) begin
      $fatal(1, "%0d flits held in the reorder RAM, expected %0d", $countones(dut.u_reorder.held_q),
             model_held);
    end
    if (dut.u_reorder.held_q == '0) $fatal(1, "no flit held in the reorder RAM at the re-initialization");
    if (held_starts == 0) $fatal(1, "no message start held in the reorder RAM at the re-initialization");
    hole_expected += predicted;
  endfunction

  // Messages of the lives ended since first_life whose start was taken and that never left
  function automatic int lost_expected(int first_life);
    int n;
    n = 0;
    for (int id = 0; id < next_id; id++) begin
      if ((start_life[id] >= first_life) && (start_life[id] < life) && !msg_done[id]) n++;
    end
    return n;
  endfunction

  // Drive inputs on the falling edge
  int reinit_at[$];
  int reinit_length;
  int deep_reinits = 0;
  int burst_lengths[2] = '{12, 40};
  int deep_done = 0;

  initial begin
    rx_flit           = '0;
    link              = '0;
    ctrl              = '0;
    nak_taken         = 1'b0;
    m_axis_rsp.tready = 1'b1;
    m_vc_ready        = '1;
    next_seq          = '0;
    ack               = '0;
    timer             = 0;
    cur_open          = 1'b0;
    send_rr           = 0;
    header_rr         = 0;
    hold_off          = 0;
    reinit_length     = 0;
    for (int v = 0; v < NumVcs; v++) begin
      sent[v]       = '0;
      limit[v]      = '0;
      vc_run[v]     = 0;
      lossy_upto[v] = -1;
    end
    for (int s = 0; s < 1024; s++) begin
      replay_store[s] = '0;
      model_taken[s]  = 1'b0;
    end
    for (int m = 0; m < int'(MaxMessages); m++) begin
      start_life[m] = -1;
    end
    model_release = '0;
    model_verdict = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    forever begin
      @(negedge clk);
      rx_flit     = '0;
      nak_taken   = 1'b0;
      link.reinit = 1'b0;
      top_up();
      apply_headers();
      drive_backpressure();

      // Re-initialize inside a long message once all of it sent so far has arrived
      if ((deep_reinits > 0) && (reinit_at.size() == 0) && (hold_off == 0) && cur_open &&
          (cur_k >= 22) && (release_seq == next_seq) && (msg_vc[cur_id] != int'(VcReduction))) begin
        deep_reinits--;
        deep_done++;
        reinit_at.push_back(cycle + 6);
        hold_off                   = 6;

        // Keep the complete messages ahead of the cut one in the buffer
        m_vc_ready[msg_vc[cur_id]] = 1'b0;
        vc_run[msg_vc[cur_id]]     = 100;
      end

      // Lose one new data flit, then re-initialize once enough flits are held behind it and the
      // receive path has been idle for 20 cycles
      if ((hole_state == 0) && (hole_targets.size() > 0) && (reinit_at.size() == 0) &&
          (hold_off == 0) && (life_flits >= 20)) begin
        hole_target = hole_targets.pop_front();
        hole_state  = 1;
      end
      if ((hole_state == 2) && (hole_behind >= hole_target) && (reinit_at.size() == 0)) begin
        hole_state = 3;
        reinit_at.push_back(cycle + 20);
        hold_off = 20;
      end

      // Re-initialize at random points of the traffic
      if ((random_reinits > 0) && (reinit_at.size() == 0) && (hold_off == 0)) begin
        random_reinits--;
        reinit_at.push_back(cycle + 200 + int'($urandom % 1300));
      end

      // Re-initialize when scheduled
      if ((reinit_at.size() > 0) && (cycle >= reinit_at[0])) begin
        void'(reinit_at.pop_front());
        reinit_length = 1 + 3 * (reinit_at.size() % 2);
        if (hole_state == 3) begin
          check_hole();
          hole_state = 0;
        end
        note_reinit();
        reinit_sender();
        hold_off = 40;
        $display("[%0d] link re-initialization, %0d cycles", cycle, reinit_length);
      end
      if (reinit_length > 0) begin
        link.reinit = 1'b1;
        reinit_length--;
      end else if (hold_off > 0) begin
        hold_off--;
      end else if ((cycle % 2) == 0) begin
        send_header();
        run_timer();
        if (!chance(bubble_permille)) begin
          send_flit();
        end
      end else begin
        run_timer();
      end
    end
  end

  // Count cycles and events
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      count_dup      <= count_dup + int'(duplicate);
      count_oow      <= count_oow + int'(out_of_window);
      count_nak      <= count_nak + int'(nak_sent);
      count_received <= count_received + int'(flit_received);
      count_lost     <= count_lost + int'(lost_message);
    end
  end

  // Follow the message starts that the receiver takes and releases in each life
  function automatic int slot_id(lmg_flit_t f, int i);
    return (i < SlotsPerHalf) ? int'(f.slots_low[i][31:0]) : int'(f.slots_high[i-SlotsPerHalf][31:0]);
  endfunction

  always @(posedge clk) begin
    lmg_flit_t f;
    if (rst_n && link.reinit) begin
      model_release = '0;
      model_verdict = '0;
      for (int q = 0; q < 1024; q++) model_taken[q] = 1'b0;
    end else if (rst_n) begin
      // A flit that fails its check at the in-order point is no longer held
      if (StageRegistered && stage_check_q && !stage_pass_q) begin
        for (int i = 0; i < NumSlots; i++) begin
          if (stage_body_q.desc[i].valid && stage_body_q.desc[i].som) begin
            start_life[int'(stage_body_q.slots[i][31:0])] = -1;
          end
        end
        if (release_seq != model_verdict) begin
          $fatal(1, "[%0d] tag failure at release %0d, expected at sequence %0d", cycle,
                 release_seq, model_verdict);
        end

        // Take back the release of the failed flit and of the flits behind it. The failed slot
        // is empty, and the later flits wait in the reorder RAM until a copy of it arrives.
        for (logic [SeqBits-1:0] q = model_verdict; q != model_release; q++) begin
          f = lmg_flit_t'(model_flit[q]);
          for (int i = 0; i < NumSlots; i++) begin
            if (f.desc[i].valid && f.desc[i].som) start_released[slot_id(f, i)] = 1'b0;
            if (f.desc[i].valid && f.desc[i].eom) end_released[slot_id(f, i)] = 1'b0;
          end
          model_taken[q] = q != model_verdict;
        end
        model_release = model_verdict;
      end else if (StageRegistered ? stage_check_q : stage_valid) begin
        model_verdict++;
      end
      if (flit_received && !duplicate && !out_of_window) begin
        f = lmg_flit_t'(rx_flit.data);
        for (int i = 0; i < NumSlots; i++) begin
          if (f.desc[i].valid && f.desc[i].som) start_life[slot_id(f, i)] = life;
        end
        model_taken[f.header.seq] = 1'b1;
        model_flit[f.header.seq]  = rx_flit.data;
        while (model_taken[model_release]) begin
          f = lmg_flit_t'(model_flit[model_release]);
          for (int i = 0; i < NumSlots; i++) begin
            if (f.desc[i].valid && f.desc[i].som) start_released[slot_id(f, i)] = 1'b1;
            if (f.desc[i].valid && f.desc[i].eom) end_released[slot_id(f, i)] = 1'b1;
          end
          model_taken[model_release] = 1'b0;
          model_release++;
        end
      end
    end
  end

  // Check m_axis
  bit                mon_in_msg = 1'b0;
  int                mon_id;
  int                mon_k;
  int                mon_vc;
  bit                hold_prev = 1'b0;
  logic [NumVcs-1:0] vc_ready_prev = '0;

  function automatic int take_expected(int v, int id);
    while ((expq[v].size() > 0) && (expq[v][0] != id) && (expq[v][0] <= lossy_upto[v])) begin
      void'(expq[v].pop_front());
      lost_seen++;
    end
    if ((expq[v].size() == 0) || (expq[v][0] != id)) begin
      $fatal(1, "[%0d] VC %0d delivered message %0d, expected %0d", cycle, v, id,
             (expq[v].size() > 0) ? expq[v][0] : -1);
    end
    return id;
  endfunction

  always @(posedge clk) begin
    int                   granules;
    int                   v;
    int                   id;
    int                   latency;
    int                   half;
    logic [TuserBits-1:0] user;
    if (rst_n) begin
      user = m_axis_req.tuser;
      v    = int'(user[TuserVcLsb+:2]);

      // First appearance of a message start
      if (m_axis_req.tvalid && !hold_prev && user[TuserStart]) begin
        if (!vc_ready_prev[v]) begin
          $fatal(1, "[%0d] message started on VC %0d while m_vc_ready was low", cycle, v);
        end
        id = int'(m_axis_req.tdata[31:0]);
        if ((phase == 0) && (id < int'(MaxMessages)) && (msg_sent_cycle[id] >= 0)) begin
          latency = cycle - msg_sent_cycle[id];
          half    = (msg_last_slot[id] < SlotsPerHalf) ? 0 : 1;
          if (latency < lat_min[half]) lat_min[half] = latency;
          if (latency > lat_max[half]) lat_max[half] = latency;
          lat_count[half]++;
        end
      end

      if (m_axis_req.tvalid && m_axis_rsp.tready) begin
        // Keep is whole granules from byte 0
        granules = 0;
        for (int k = 0; k < BeatGranules; k++) begin
          if (m_axis_req.tkeep[k*GranuleBytes+:GranuleBytes] == '1) begin
            if (granules != k) $fatal(1, "[%0d] TKEEP not contiguous", cycle);
            granules++;
          end else if (m_axis_req.tkeep[k*GranuleBytes+:GranuleBytes] != '0) begin
            $fatal(1, "[%0d] TKEEP not granule-aligned", cycle);
          end
        end
        if ((granules == 0) || (!m_axis_req.tlast && (granules != BeatGranules))) begin
          $fatal(1, "[%0d] TKEEP %0d granules on a beat with TLAST %0d", cycle, granules,
                 m_axis_req.tlast);
        end

        // Message framing and contents
        if (user[TuserStart]) begin
          if (mon_in_msg) $fatal(1, "[%0d] start inside a message", cycle);
          mon_id     = take_expected(v, int'(m_axis_req.tdata[31:0]));
          mon_k      = 0;
          mon_vc     = v;
          mon_in_msg = 1'b1;
        end else if (!mon_in_msg || (v != mon_vc)) begin
          $fatal(1, "[%0d] beat without a start on VC %0d", cycle, v);
        end
        for (int k = 0; k < granules; k++) begin
          if (m_axis_req.tdata[k*GranuleBits+:GranuleBits] != granule_value(mon_id, mon_k)) begin
            $fatal(1, "[%0d] message %0d granule %0d data mismatch", cycle, mon_id, mon_k);
          end
          mon_k++;
        end

        // Check that unused granules of a last beat are zero
        for (int k = granules; k < BeatGranules; k++) begin
          if (m_axis_req.tdata[k*GranuleBits+:GranuleBits] != '0) begin
            $fatal(1, "[%0d] message %0d unused granule %0d not zero", cycle, mon_id, k);
          end
        end
        if (!m_axis_req.tlast && user[TuserError]) begin
          $fatal(1, "[%0d] error bit before the last beat", cycle);
        end
        if (mon_k > msg_len[mon_id]) $fatal(1, "[%0d] message %0d too long", cycle, mon_id);
        if (m_axis_req.tlast) begin
          if (mon_k != msg_len[mon_id]) begin
            $fatal(1, "[%0d] message %0d ended after %0d of %0d granules", cycle, mon_id, mon_k,
                   msg_len[mon_id]);
          end
          if (user[TuserError] != msg_cut[mon_id]) begin
            $fatal(1, "[%0d] message %0d error bit %0d, cut %0d", cycle, mon_id, user[TuserError],
                   msg_cut[mon_id]);
          end
          cut_delivered += int'(msg_cut[mon_id]);
          msg_done[mon_id] = 1'b1;
          if (msg_cut[mon_id]) cut_by_mode[msg_mark[mon_id]]++;
          void'(expq[v].pop_front());
          mon_in_msg = 1'b0;
          delivered++;
          last_progress = cycle;
        end
      end
      hold_prev     = m_axis_req.tvalid && !m_axis_rsp.tready;
      vc_ready_prev = m_vc_ready;
    end
  end

  // Check engine-mode granules
  bit red_in_msg = 1'b0;
  int red_id;
  int red_k;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < SlotsPerHalf; i++) begin
        if (red_granules[i].valid) begin
          if (!engine || (red_granules[i].vc != VcReduction)) begin
            $fatal(1, "[%0d] unexpected granule on red_granules", cycle);
          end
          if (red_granules[i].som) begin
            if (red_in_msg) $fatal(1, "[%0d] red_granules start inside a message", cycle);
            red_id     = take_expected(int'(VcReduction), int'(red_granules[i].data[31:0]));
            red_k      = 0;
            red_in_msg = 1'b1;
          end else if (!red_in_msg) begin
            $fatal(1, "[%0d] red_granules granule outside a message", cycle);
          end
          if (red_granules[i].data != granule_value(red_id, red_k)) begin
            $fatal(1, "[%0d] red message %0d granule %0d mismatch", cycle, red_id, red_k);
          end
          red_k++;
          if (red_granules[i].eom != (red_k == msg_len[red_id])) begin
            $fatal(1, "[%0d] red message %0d end flag wrong at granule %0d", cycle, red_id,
                   red_k - 1);
          end
          if (red_granules[i].eom) begin
            msg_done[red_id] = 1'b1;
            void'(expq[int'(VcReduction)].pop_front());
            red_in_msg = 1'b0;
            delivered_red++;
            last_progress = cycle;
          end
        end
      end
    end
  end

  // Coverage of the internal paths
  logic [SeqBits-1:0] release_prev = '0;
  bit reinit_prev = 1'b0;
  int cov_straight = 0;
  int cov_store = 0;
  int cov_drain = 0;
  int cov_drain_store = 0;
  int cov_defer = 0;
  int cov_drain_back = 0;
  int drain_run = 0;
  int drain_run_max = 0;
  bit drain_prev = 1'b0;
  int cov_read_pair = 0;
  int cov_read_beside_write = 0;
  int cov_commit[NumVcs];
  int cov_recommit[NumVcs];
  int cov_read[NumVcs];
  int cov_evict[NumVcs];
  int cov_restore[NumVcs];
  int max_occupancy[NumVcs];

  always @(posedge clk) begin
    logic [SeqBits-1:0] top_offset;
    if (rst_n) begin
      cov_straight += int'(dut.u_reorder.straight);
      cov_store += int'(dut.u_reorder.store);
      cov_drain += int'(dut.u_reorder.drain);
      cov_drain_store += int'(dut.u_reorder.drain && dut.u_reorder.store);
      cov_defer += int'(dut.u_reorder.defer);
      cov_drain_back += int'(dut.u_reorder.drain && drain_prev);
      drain_run = dut.u_reorder.drain ? drain_run + 1 : 0;
      if (drain_run > drain_run_max) drain_run_max = drain_run;
      drain_prev = dut.u_reorder.drain;
      top_offset = top_seq - release_seq;
      if (!reinit_prev && (top_offset > SeqBits'(WindowFlits))) begin
        $fatal(1, "[%0d] pointers out of order: release %0d top %0d", cycle, release_seq, top_seq);
      end
      release_prev = release_seq;
      reinit_prev  = link.reinit;
    end
  end

  for (genvar v = 0; v < NumVcs; v++) begin : g_cov
    assign buffer_empty[v] = dut.g_vc[v].u_buffer.wp_q == dut.g_vc[v].u_buffer.rp_q;
    initial begin
      cov_commit[v]    = 0;
      cov_recommit[v]  = 0;
      cov_read[v]      = 0;
      cov_evict[v]     = 0;
      cov_restore[v]   = 0;
      max_occupancy[v] = 0;
    end
    always @(posedge clk) begin
      int occupancy;
      if (rst_n) begin
        cov_commit[v] += int'(dut.g_vc[v].u_buffer.commit_write);
        cov_recommit[v] += int'(dut.g_vc[v].u_buffer.recommit);
        cov_read[v] += $countones(dut.g_vc[v].u_buffer.read_issue);
        cov_read_pair += int'(dut.g_vc[v].u_buffer.read_issue == 2'b11);
        cov_read_beside_write += int'((dut.g_vc[v].u_buffer.read_issue != '0) &&
                                      (dut.g_vc[v].u_buffer.bank_we != '0));
        cov_evict[v] += int'(dut.g_vc[v].u_buffer.evict_copy != '0);
        cov_restore[v] += int'(dut.g_vc[v].u_buffer.restore_issue);
        occupancy = (int'(dut.g_vc[v].u_buffer.wp_q) - int'(dut.g_vc[v].u_buffer.rp_q)) &
                    (2 * int'(BufferGranules) - 1);
        if (occupancy > max_occupancy[v]) max_occupancy[v] = occupancy;
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > CycleLimit) $fatal(1, "watchdog: cycle limit reached");
    if (rst_n && ((cycle - last_progress) > StallLimit)) begin
      $fatal(1, "watchdog: no delivery for %0d cycles in phase %0d (release %0d top %0d)",
             StallLimit, phase, release_seq, top_seq);
    end
  end

  // Phases
  bit drop_stale = 1'b0;

  function automatic bit drained();
    bit empty;
    empty = !cur_open && (resendq.size() == 0) && (next_seq == ack);

    // Messages of an ended life that are not in a receive buffer will never come
    if (drop_stale && empty && (reinit_at.size() == 0) && !m_axis_req.tvalid) begin
      for (int v = 0; v < NumVcs; v++) begin
        if ((txq[v].size() == 0) && buffer_empty[v]) begin
          while ((expq[v].size() > 0) && (expq[v][0] <= lossy_upto[v])) begin
            void'(expq[v].pop_front());
            lost_seen++;
          end
        end
      end
    end
    for (int v = 0; v < NumVcs; v++) begin
      empty = empty && (txq[v].size() == 0) && (expq[v].size() == 0);
    end
    return empty && (generated_in_phase >= phase_target);
  endfunction

  // Compare lost_message pulses with the messages that the ended lives dropped
  int check_life;
  int check_pulses;

  function automatic void lost_check_start();
    check_life   = life;
    check_pulses = count_lost;
  endfunction

  task automatic lost_check_end(string name, int predicted);
    int expected;
    repeat (20) @(posedge clk);
    expected = lost_expected(check_life);
    $display("[%0d] %s: %0d re-initializations, %0d messages taken and never delivered, %0d lost_message pulses%s",
             cycle, name, life - check_life, expected, count_lost - check_pulses,
             (predicted >= 0) ? $sformatf(", %0d predicted from the held flits", predicted) : "");
    if (count_lost - check_pulses != expected) begin
      $fatal(1, "%s: %0d lost_message pulses, expected %0d", name, count_lost - check_pulses, expected);
    end
    if ((predicted >= 0) && (predicted != expected)) begin
      $fatal(1, "%s: %0d messages dropped, %0d predicted from the held flits", name, expected, predicted);
    end
  endtask

  task automatic run_phase(int number, int messages);
    phase              = number;
    phase_target       = messages;
    generated_in_phase = 0;
    last_progress      = cycle;
    while (!drained() || (random_reinits > 0) || (reinit_at.size() > 0) || (hole_targets.size() > 0) ||
           (hole_state != 0)) begin
      @(posedge clk);
      if ((cycle % 5000) == 0) begin
        $display("[%0d] phase %0d: %0d delivered, %0d on red_granules, release %0d top %0d", cycle,
                 phase, delivered, delivered_red, release_seq, top_seq);
      end
    end
    repeat (50) @(posedge clk);
    $display("[%0d] phase %0d done: %0d delivered, %0d on red_granules", cycle, phase, delivered,
             delivered_red);
  endtask

  // Set the fault rates of a phase in permille, and its bubbles, idle cycles and backpressure
  task automatic set_faults(int loss, int header_loss, int dup, int oow, int cut, int bad,
                            int bubble, int idle, bit pressure);
    loss_permille        = loss;
    header_loss_permille = header_loss;
    dup_permille         = dup;
    oow_permille         = oow;
    cut_permille         = cut;
    bad_permille         = bad;
    bubble_permille      = bubble;
    idle_permille        = idle;
    backpressure         = pressure;
  endtask

  initial begin
    wait (rst_n);

    // Latency with no errors and no backpressure, one message pair at a time
    $display("[%0d] phase 0: latency", cycle);
    idle_permille = 0;
    for (int n = 0; n < 60; n++) begin
      phase_target       = 0;
      generated_in_phase = 0;
      phase              = 0;
      for (int m = 0; m < 2; m++) begin
        msg_len[next_id]        = 1 + ($urandom % 7);
        msg_vc[next_id]         = (n + 2 * m) % NumVcs;
        msg_sent_cycle[next_id] = -1;
        msg_cut[next_id]        = 1'b0;
        txq[msg_vc[next_id]].push_back(next_id);
        next_id++;
      end
      while (!drained()) @(posedge clk);
      repeat (10) @(posedge clk);
    end
    $display(
      "[%0d] latency, flit to first beat, message ending in the first half: %0d..%0d cycles (%0d messages)",
      cycle, lat_min[0], lat_max[0], lat_count[0]);
    $display(
      "[%0d] latency, flit to first beat, message ending in the second half: %0d..%0d cycles (%0d messages)",
      cycle, lat_min[1], lat_max[1], lat_count[1]);
    if ((lat_count[0] == 0) || (lat_count[1] == 0)) $fatal(1, "latency not measured");
    if ((lat_max[0] > LatencyBudget + StageLatency) || (lat_max[1] > LatencyBudget + StageLatency)) begin
      $fatal(1, "latency above the %0d-cycle budget", LatencyBudget + StageLatency);
    end

    // Link mode with losses, duplicates, out-of-window flits and backpressure
    set_faults(30, 30, 20, 10, 20, 20, 50, 50, 1'b1);
    $display("[%0d] phase 1: link mode, errors and backpressure", cycle);
    run_phase(1, 3000);

    // Tag failures at the in-order point, with a registered stage that stalls
    if (Sec) begin
      fail_permille    = 30;
      stall_permille   = 100;
      $display("[%0d] phase 1b: tag failures at the in-order point", cycle);
      run_phase(1, 3000);
      fail_permille    = 0;
      stall_permille   = 0;
      repeat (4) @(posedge clk);
      if (tag_fails < 20) $fatal(1, "only %0d tag failures at the in-order point", tag_fails);
      if (renak_due.size() != 0 || renaks + renak_cancels != tag_fails)
        $fatal(1, "%0d tag failures, %0d NAKed again, %0d replaced by an arriving copy, %0d open",
               tag_fails, renaks, renak_cancels, renak_due.size());
      $display("[%0d] %0d tag failures: %0d NAKed again, %0d replaced by an arriving copy", cycle,
               tag_fails, renaks, renak_cancels);
      $display("[%0d] %0d back-to-back presentations, %0d discarded behind a failed verdict, %0d key-slot refusals mid-burst",
               cycle, back_to_back, discards, burst_refusals);
      if (back_to_back < 100 || discards < 2 || burst_refusals < 10)
        $fatal(1, "phase 1b: expected at least 100 back-to-back presentations, 2 discards and 10 key-slot refusals mid-burst");
    end else begin
      $display("[%0d] phase 1b skipped, because tag failures need the in-order check (Sec)", cycle);
    end

    // Engine mode, VC 2 on red_granules
    engine           = 1'b1;
    ctrl.engine_mode = 1'b1;
    $display("[%0d] phase 2: engine mode", cycle);
    run_phase(2, 3000);
    engine           = 1'b0;
    ctrl.engine_mode = 1'b0;
    repeat (10) @(posedge clk);

    // Link re-initializations in mid-traffic
    $display("[%0d] phase 3: re-initialization", cycle);
    lost_check_start();
    reinit_at.push_back(cycle + 3000);
    reinit_at.push_back(cycle + 9000);
    run_phase(3, 3000);
    if (reinit_at.size() != 0) $fatal(1, "re-initialization not exercised");
    lost_check_end("phase 3", -1);

    // Re-initializations that cut a long message after all its flits so far arrived
    begin
      int lost_before;
      int pulses_before;
      lost_before          = lost_seen;
      pulses_before        = count_lost;
      set_faults(0, 0, 0, 0, 0, 0, bubble_permille, idle_permille, backpressure);
      long_messages        = 1'b1;
      deep_reinits         = 12;
      $display("[%0d] phase 4: re-initialization inside long messages", cycle);
      lost_check_start();
      run_phase(4, 1500);
      lost_check_end("phase 4", -1);
      if (deep_reinits != 0) $fatal(1, "only %0d of 12 deep re-initializations ran", deep_done);
      if ((lost_seen - lost_before) != deep_done) begin
        $fatal(1, "%0d messages lost in phase 4, expected %0d", lost_seen - lost_before, deep_done);
      end
      if ((count_lost - pulses_before) != deep_done) begin
        $fatal(1, "%0d lost_message pulses in phase 4, expected %0d", count_lost - pulses_before,
               deep_done);
      end
    end

    // Bursts of lost flits with the replay timer off, recovered by NAKs alone
    replay_period = 1000000;
    long_messages = 1'b0;
    foreach (burst_lengths[b]) begin
      int lost_total;
      for (int q = 0; q < 1024; q++) begin
        nak_count[q]  = 0;
        burst_lost[q] = 1'b0;
      end
      burst_start = cycle + 300;
      burst_left  = burst_lengths[b];
      $display("[%0d] phase 5: burst of %0d lost flits", cycle, burst_lengths[b]);
      run_phase(5, 500);
      lost_total = 0;
      for (int q = 0; q < 1024; q++) begin
        lost_total += int'(burst_lost[q]);
        if (nak_count[q] != int'(burst_lost[q])) begin
          $fatal(1, "sequence %0d NAKed %0d times, lost %0d", q, nak_count[q], burst_lost[q]);
        end
      end
      $display("[%0d] burst of %0d flits: %0d data flits lost, each NAKed exactly once", cycle,
               burst_lengths[b], lost_total);
      if (lost_total < burst_lengths[b] / 2) $fatal(1, "burst hit too few data flits");
    end
    replay_period = 240;

    // Re-initializations at random points, with flits held, under check and being unpacked
    set_faults(30, 30, 20, 10, 20, 20, 50, 50, 1'b1);
    fail_permille        = Sec ? 30 : 0;
    stall_permille       = Sec ? 100 : 0;
    drop_stale           = 1'b1;
    random_reinits       = 16;
    reinit_total         = 0;
    reinit_held          = 0;
    reinit_busy          = 0;
    $display("[%0d] phase 6: re-initializations at random points", cycle);
    lost_check_start();
    run_phase(6, 12000);
    lost_check_end("phase 6", -1);
    $display("[%0d] phase 6: %0d re-initializations, %0d with flits in the reorder RAM, %0d with a flit presented, under check or unpacked",
             cycle, reinit_total, reinit_held, reinit_busy);
    if ((reinit_total != 16) || (reinit_held < 4) || (reinit_busy < 2)) begin
      $fatal(1, "phase 6 did not re-initialize with flits held and in the pipeline often enough");
    end
    fail_permille    = 0;
    stall_permille   = 0;
    repeat (4) @(posedge clk);

    // Re-initializations with flits held behind a hole that is never filled
    set_faults(0, 0, 0, 0, 0, 0, bubble_permille, idle_permille, 1'b0);
    ignore_naks          = 1'b1;
    replay_period        = 1000000;
    hole_targets         = '{2, 30, 120, 200};
    life_flits           = 0;
    hole_expected        = 0;
    hole_first_id        = next_id;
    $display("[%0d] phase 7: re-initialization with flits held behind a hole", cycle);
    lost_check_start();
    run_phase(7, 4000);
    if (hole_state != 0) $fatal(1, "phase 7 ended with a hole open");
    lost_check_end("phase 7", hole_expected);
    ignore_naks   = 1'b0;
    replay_period = 240;
    drop_stale    = 1'b0;

    // Final counters
    $display("flits sent %0d, resent %0d, NAKs %0d, good data flits %0d", flits_sent, resends,
             count_nak, count_received);
    $display("duplicates %0d (injected %0d), out of window %0d (injected %0d)", count_dup,
             injected_dup, count_oow, injected_oow);
    $display(
      "delivered %0d on m_axis, %0d on red_granules, %0d lost to re-initialization (%0d lost_message pulses)",
      delivered, delivered_red, lost_seen, count_lost);
    $display("cut messages delivered with the error bit %0d: %0d ended by a start, %0d by a mark in the same flit, %0d by a mark in the next flit",
             cut_delivered, cut_by_mode[0], cut_by_mode[1], cut_by_mode[2]);
    $display("reorder: %0d straight, %0d stored, %0d drained", cov_straight, cov_store, cov_drain);
    $display("reorder drain: %0d in the cycle after a drain, %0d beside a store, %0d stores deferred, longest run %0d cycles",
             cov_drain_back, cov_drain_store, cov_defer, drain_run_max);
    for (int v = 0; v < NumVcs; v++) begin
      $display(
        "VC %0d buffer: peak %0d granules, %0d row writes, %0d rewrites after a cut, %0d row reads, %0d evicted rows kept, %0d restores",
        v, max_occupancy[v], cov_commit[v], cov_recommit[v], cov_read[v], cov_evict[v],
        cov_restore[v]);
    end
    $display("buffer banks: %0d cycles with a row read from both banks, %0d with a row read beside a row write",
             cov_read_pair, cov_read_beside_write);
    if (count_oow != injected_oow) $fatal(1, "out_of_window count differs from injected");
    if (count_dup < injected_dup) $fatal(1, "duplicates not all counted");
    if (count_nak == 0) $fatal(1, "no NAK was sent");
    if (delivered_red == 0) $fatal(1, "nothing delivered on red_granules");
    if (cut_delivered == 0) $fatal(1, "no cut message delivered");
    if ((cut_by_mode[0] == 0) || (cut_by_mode[1] == 0) || (cut_by_mode[2] == 0)) begin
      $fatal(1, "a way of ending a cut message was not exercised");
    end
    if ((cov_restore[0] + cov_restore[1] + cov_restore[3]) == 0) begin
      $fatal(1, "no row restored after a re-initialization");
    end
    if ((cov_store == 0) || (cov_drain == 0)) $fatal(1, "reorder RAM not exercised");
    if ((cov_drain_back == 0) || (cov_drain_store == 0) || (cov_defer == 0)) begin
      $fatal(1, "reorder drain never ran faster than the line");
    end
    if (cov_read_beside_write == 0) $fatal(1, "no row read beside a row write");
    if ((max_occupancy[0] < NearFull) && (max_occupancy[1] < NearFull) &&
        (max_occupancy[3] < NearFull)) begin
      $fatal(1, "no receive buffer came near full");
    end
    $display("PASS tb_rx_order");
    $finish;
  end

endmodule
