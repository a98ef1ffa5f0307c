// Replay unit testbench

// Records keep whole structs, of which the checks read only some fields
/* verilator lint_off UNUSEDSIGNAL */
module tb_replay;
  import lmg_pkg::*;

  localparam int ClockPeriod = 10;
  localparam int FwdDelay = 16;
  localparam int RevDelay = 16;
  localparam int WatchdogCycles = 300000;
  localparam int SeqSpace = 1 << SeqBits;
  localparam int HistDepth = 16;
  localparam int RawWords = (BodyBits + 31) / 32;
  localparam int DefaultPeriod = 128;
  localparam int DefaultLimit = 8;
  localparam int NakLatencyBudget = 5;

  // Clock, reset and DUT ports
  logic clk;
  logic rst_n = 1'b0;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  lmg_tx_flit_t                 new_flit;
  logic                         new_ready;
  lmg_rx_ctl_t                  rx_ctl;
  lmg_rx_adv_t                  adv;
  logic                         nak_taken;
  lmg_link_ctl_t                link;
  lmg_port_ctrl_t               ctrl;
  lmg_half_t                    tx_half;
  logic           [SeqBits-1:0] ack_point;
  logic                         retrain_request;
  logic                         flit_sent;
  logic                         replay;
  logic                         go_back_n;
  logic                         timer_expiry;
  logic                         nak_received;

  lmg_replay dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .new_flit       (new_flit),
      .new_ready      (new_ready),
      .rx_ctl         (rx_ctl),
      .adv            (adv),
      .nak_taken      (nak_taken),
      .link           (link),
      .ctrl           (ctrl),
      .tx_half        (tx_half),
      .ack_point      (ack_point),
      .retrain_request(retrain_request),
      .flit_sent      (flit_sent),
      .replay         (replay),
      .go_back_n      (go_back_n),
      .timer_expiry   (timer_expiry),
      .nak_received   (nak_received)
  );

  // Channel items
  typedef struct packed {
    int due;
    int abs_seq;
    bit data;
    bit lost;
  } fwd_item_t;

  typedef struct packed {
    int          due;
    lmg_header_t header;
    bit          nak;
    int          abs_seq;
  } rev_item_t;

  typedef struct packed {
    lmg_header_t header;
    bit          track;
    int          abs_seq;
  } inject_item_t;

  int cyc;

  initial begin
    cyc = 0;
    forever @(posedge clk) cyc++;
  end

  // Source of new flits (absolute sequence numbers)
  lmg_body_t                    src_body                   [int];
  int                           accept_cycle               [int];
  int                           src_next = 0;
  int                           src_limit = 0;
  int                           src_valid_pct = 100;
  bit                           src_offering = 1'b0;

  // Transmit monitor
  bit                           have_first = 1'b0;
  logic          [HalfBits-1:0] first_data;
  int                           tx_new_max = -1;
  bit                           cur_data;
  int                           cur_abs;
  bit                           cur_resend;
  lmg_link_ctl_t                link_prev;
  lmg_rx_adv_t                  adv_prev;
  lmg_rx_ctl_t                  rx_prev;
  bit                           hdr_last_nak = 1'b0;
  logic          [ SeqBits-1:0] hdr_last_ack = '0;
  int                           nak_after_nak = 0;
  int                           nak_held_resync = 0;
  int                           nak_held_ack_due = 0;
  int                           hdr_vc = 0;
  int                           tb_ack = 0;
  int                           ack_hist                   [HistDepth];
  bit                           pass_active = 1'b0;
  int                           pass_from = 0;
  int                           pass_last = 0;
  int                           resend_count               [int];
  int                           resend_cycles              [int]       [$];
  int                           max_outstanding = 0;

  // Receiving peer
  int                           peer_rel = 0;
  int                           peer_top = 0;
  bit                           peer_held                  [int];
  int                           peer_naks                  [        $];
  bit                           peer_last_nak = 1'b0;
  int                           peer_dups = 0;

  // Channels and faults
  fwd_item_t                    fwd_q                      [        $];
  rev_item_t                    rev_q                      [        $];
  inject_item_t                 inject_q                   [        $];
  int                           fwd_drop                   [int];
  int                           fwd_drop_per10k = 0;
  int                           rev_drop_per10k = 0;
  bit                           renak_mode = 1'b0;
  bit                           rev_block = 1'b0;
  int                           rev_drop_nak_abs = -1;
  bit                           link_up = 1'b0;
  int                           peer_phase = 0;
  bit                           rev_jitter = 1'b0;

  // Link and register controls set by the scenarios
  bit                           ctl_flit_enable = 1'b0;
  bit                           ctl_data_enable = 1'b0;
  bit                           ctl_resync = 1'b0;
  int                           rewind_req = 0;
  int                           rewind_done = 0;
  int                           reinit_req = 0;
  int                           reinit_done = 0;
  int                           ctl_period = DefaultPeriod;
  int                           ctl_limit = DefaultLimit;

  // Advertised receive state, TB side
  bit                           offer_nak = 1'b0;
  logic          [ SeqBits-1:0] offer_nak_seq = '0;
  int                           naks_taken = 0;

  // Statistics and per-scenario records
  int                           nak_open                   [int];
  int                           nak_lat                    [        $];
  bit                           nak_live                   [int];
  bit                           timer_live                 [int];
  int                           pass_end = -1;
  int                           last_resend = -1;
  int                           quiet_lat                  [        $];
  int                           replay_order               [        $];
  bit                           nak_quiet                  [int];
  int                           nak_deliveries             [int]       [$];
  int                           gbn_cycles                 [        $];
  int                           expiry_cycles              [        $];
  int                           retrain_cycles             [        $];
  int                           rewind_cycles              [        $];
  int                           new_count = 0;
  int                           resend_total = 0;
  int                           null_count = 0;
  int                           total_gbn = 0;
  int                           total_expiry = 0;
  int                           all_quiet_lat              [        $];
  int                           all_nak_lat                [        $];

  function automatic int wrap(input int value);
    return ((value % SeqSpace) + SeqSpace) % SeqSpace;
  endfunction

  function automatic int ack_at(input int cycle);
    if (cycle < 0) begin
      return 0;
    end
    return ack_hist[cycle%HistDepth];
  endfunction

  function automatic lmg_body_t random_body();
    logic [RawWords*32-1:0] raw;
    for (int w = 0; w < RawWords; w++) begin
      raw[w*32+:32] = $urandom;
    end
    return lmg_body_t'(raw[BodyBits-1:0]);
  endfunction

  function automatic lmg_header_t make_header(input lmg_ack_e ack_type,
                                              input logic [SeqBits-1:0] ack_seq);
    lmg_header_t header;
    header = '0;
    header.ack_type = ack_type;
    header.ack_seq = ack_seq;
    return header;
  endfunction

  function automatic bit chance(input int per10k);
    return ($urandom_range(0, 9999) < per10k);
  endfunction

  task automatic fail(input string reason);
    $display("[%0d] FAIL %s", cyc, reason);
    $fatal(1, "tb_replay: %s", reason);
  endtask

  // Check one header, built in the previous cycle from the inputs of that cycle
  task automatic check_header(input lmg_header_t header);
    bit exp_nak;
    int distance;
    exp_nak = adv_prev.nak_valid && !link_prev.resync &&
              !(hdr_last_nak && adv_prev.ack_seq != hdr_last_ack);
    if (exp_nak && hdr_last_nak) nak_after_nak++;
    if (adv_prev.nak_valid && link_prev.resync) nak_held_resync++;
    if (adv_prev.nak_valid && !link_prev.resync && !exp_nak) nak_held_ack_due++;
    if (exp_nak) begin
      if (header.ack_type != AckNak || header.ack_seq != adv_prev.nak_seq) begin
        fail($sformatf(
             "header carries %0d/%0d, NAK %0d expected",
             header.ack_type,
             header.ack_seq,
             adv_prev.nak_seq
             ));
      end
    end else if (header.ack_type != AckAck || header.ack_seq != adv_prev.ack_seq) begin
      fail($sformatf(
           "header carries %0d/%0d, ACK %0d expected",
           header.ack_type,
           header.ack_seq,
           adv_prev.ack_seq
           ));
    end
    if (nak_taken !== exp_nak) begin
      fail("nak_taken does not match the header");
    end
    hdr_last_nak = exp_nak;
    if (!exp_nak) hdr_last_ack = adv_prev.ack_seq;
    if (header.credit_vc != 2'(hdr_vc) ||
        header.credit_limit != adv_prev.credit_limit[hdr_vc]) begin
      fail($sformatf(
           "credit field VC %0d limit %0d, expected VC %0d limit %0d",
           header.credit_vc,
           header.credit_limit,
           hdr_vc,
           adv_prev.credit_limit[hdr_vc]
           ));
    end
    hdr_vc = (hdr_vc + 1) % NumVcs;
    if (header.resync != link_prev.resync) begin
      fail("resync flag does not follow the link");
    end
    if (header.reserved != '0) begin
      fail("reserved header bits set");
    end

    // Classify the flit against the newest data flit sent so far
    cur_data = header.data;
    if (!header.data) begin
      null_count++;
      if (int'(header.seq) != wrap(tx_new_max + 1)) begin
        fail($sformatf("null flit seq %0d, expected %0d", header.seq, wrap(tx_new_max + 1)));
      end
      return;
    end
    if (!link_prev.data_enable || link_prev.rewind || link_prev.reinit) begin
      fail("data flit sent while data is disabled");
    end
    distance = wrap(tx_new_max + 1 - int'(header.seq));
    if (distance == 0) begin
      cur_abs = tx_new_max + 1;
      cur_resend = 1'b0;
      if (!accept_cycle.exists(cur_abs)) begin
        fail($sformatf("data flit %0d was never accepted", cur_abs));
      end
      if (accept_cycle[cur_abs] != cyc - 1) begin
        fail($sformatf(
             "new flit %0d accepted in cycle %0d, first half in %0d",
             cur_abs,
             accept_cycle[cur_abs],
             cyc
             ));
      end
      if (cur_abs + 1 - ack_at(cyc - 2) > WindowFlits) begin
        fail($sformatf("window over %0d flits", WindowFlits));
      end
      if (cur_abs + 1 - ack_at(cyc - 2) > max_outstanding) begin
        max_outstanding = cur_abs + 1 - ack_at(cyc - 2);
      end
      if (pass_active && cyc >= pass_from && ack_at(cyc - 2) <= tx_new_max) begin
        fail($sformatf("new flit %0d during a go-back-N pass", cur_abs));
      end
      if (pass_active) begin
        pass_end = cyc;
      end
      pass_active = 1'b0;
      tx_new_max  = cur_abs;
      new_count++;
    end else begin
      if (distance > WindowFlits) begin
        fail($sformatf("resend seq %0d is outside the window", header.seq));
      end
      cur_abs = tx_new_max + 1 - distance;
      cur_resend = 1'b1;
      if (cur_abs < ack_at(cyc - 2)) begin
        fail($sformatf("resend of %0d after its ACK", cur_abs));
      end
      if (pass_active && cyc >= pass_from) begin
        if (cur_abs <= pass_last) begin
          fail($sformatf("go-back-N pass sent %0d after %0d", cur_abs, pass_last));
        end
        for (int x = pass_last + 1; x < cur_abs; x++) begin
          if (x >= ack_at(cyc - 2)) begin
            fail($sformatf("go-back-N pass skipped %0d", x));
          end
        end
        pass_last = cur_abs;
        if (cur_abs == tx_new_max) begin
          pass_active = 1'b0;
          pass_end = cyc;
        end
      end else begin
        // A selective replay needs a NAK or a timer expiry that is still live
        if (!nak_live.exists(cur_abs) && !timer_live.exists(cur_abs)) begin
          fail($sformatf("replay of %0d without a live NAK or expiry", cur_abs));
        end
        nak_live.delete(cur_abs);
        timer_live.delete(cur_abs);
        replay_order.push_back(cur_abs);
      end
      resend_total++;
      if (!resend_count.exists(cur_abs)) begin
        resend_count[cur_abs] = 0;
      end
      resend_count[cur_abs]++;
      resend_cycles[cur_abs].push_back(cyc);
      // A NAK served with no other resend in between measures the bare path
      if (nak_open.exists(cur_abs)) begin
        nak_lat.push_back(cyc - nak_open[cur_abs]);
        if (nak_quiet[cur_abs] && last_resend < nak_open[cur_abs]) begin
          quiet_lat.push_back(cyc - nak_open[cur_abs]);
        end
        nak_open.delete(cur_abs);
      end
      last_resend = cyc;
    end
  endtask

  // Check a whole flit and put it on the channel
  task automatic finish_flit(input logic [HalfBits-1:0] second_data);
    lmg_flit_t flit;
    lmg_body_t body;
    bit        drop;
    flit = lmg_flit_t'({second_data, first_data});
    if (flit.crc != '0 || flit.parity != '0 || flit.desc_reserved != '0) begin
      fail("CRC, parity or reserved descriptor bits not zero");
    end
    body.key_slot = flit.header.key_slot;
    body.cut = flit.cut;
    body.desc = flit.desc;
    body.slots = {flit.slots_high, flit.slots_low};
    if (cur_data) begin
      if (body !== src_body[cur_abs]) begin
        fail($sformatf("%s of %0d carries the wrong body", cur_resend ? "resend" : "flit", cur_abs
             ));
      end
    end else if (body != '0) begin
      fail("null flit carries descriptors or slots");
    end

    // Lose the flit on the channel as the scenario asks
    drop = !link_up;
    if (cur_data && fwd_drop.exists(cur_abs) && fwd_drop[cur_abs] > 0) begin
      fwd_drop[cur_abs]--;
      drop = 1'b1;
      $display("[%0d] channel drops %s of %0d", cyc, cur_resend ? "resend" : "flit", cur_abs);
    end else if (chance(fwd_drop_per10k)) begin
      drop = 1'b1;
    end
    if (!drop) begin
      fwd_q.push_back('{due: cyc + FwdDelay, abs_seq: cur_data ? cur_abs : tx_new_max + 1,
                      data: cur_data, lost: 1'b0});
    end else if (link_up && cur_data && cur_resend) begin
      fwd_q.push_back('{due: cyc + FwdDelay, abs_seq: cur_abs, data: 1'b1, lost: 1'b1});
    end
  endtask

  // Peer receiver: reorder window of 256, NAK every hole once
  task automatic peer_receive(input fwd_item_t item);
    int a;
    a = item.abs_seq;
    if (item.lost) begin
      if (renak_mode && a >= peer_rel && !peer_held.exists(a)) begin
        peer_naks.push_back(a);
      end
      return;
    end
    if (!item.data) begin
      for (int x = peer_top; x < a; x++) begin
        if (!peer_held.exists(x)) begin
          peer_naks.push_back(x);
        end
      end
      if (a > peer_top) begin
        peer_top = a;
      end
      return;
    end
    if (a < peer_rel || peer_held.exists(a)) begin
      peer_dups++;
      return;
    end
    if (a >= peer_rel + WindowFlits) begin
      fail($sformatf("peer got %0d beyond its window at %0d", a, peer_rel));
    end
    peer_held[a] = 1'b1;
    if (a >= peer_top) begin
      for (int x = peer_top; x < a; x++) begin
        if (!peer_held.exists(x)) begin
          peer_naks.push_back(x);
        end
      end
      peer_top = a + 1;
    end
    while (peer_held.exists(
        peer_rel
    )) begin
      peer_held.delete(peer_rel);
      peer_rel++;
    end
  endtask

  // Peer header: one NAK at most every other header, otherwise the cumulative ACK
  task automatic peer_header();
    rev_item_t item;
    bit        drop;
    int        x;
    item = '0;
    item.due = cyc + RevDelay + (rev_jitter ? int'($urandom_range(0, 1)) : 0);
    if (!peer_last_nak) begin
      while (peer_naks.size() > 0 && !item.nak) begin
        x = peer_naks.pop_front();
        if (x >= peer_rel && !peer_held.exists(x)) begin
          item.nak = 1'b1;
          item.abs_seq = x;
        end
      end
    end
    if (!item.nak) begin
      item.abs_seq = peer_rel;
    end
    item.header.ack_type = item.nak ? AckNak : AckAck;
    item.header.ack_seq = SeqBits'(item.abs_seq);
    item.header.seq = SeqBits'($urandom);
    item.header.data = 1'($urandom);
    peer_last_nak = item.nak;
    drop = rev_block || chance(rev_drop_per10k);
    if (item.nak && item.abs_seq == rev_drop_nak_abs) begin
      drop = 1'b1;
      rev_drop_nak_abs = -1;
      $display("[%0d] channel drops the NAK of %0d", cyc, item.abs_seq);
    end
    if (!drop) begin
      rev_q.push_back(item);
    end
  endtask

  // Forget every sequence after a re-initialization
  task automatic model_reinit();
    hdr_last_nak = 1'b0;
    hdr_last_ack = '0;
    src_body.delete();
    accept_cycle.delete();
    src_next = 0;
    src_limit = 0;
    src_offering = 1'b0;
    tx_new_max = -1;
    tb_ack = 0;
    for (int i = 0; i < HistDepth; i++) begin
      ack_hist[i] = 0;
    end
    pass_active = 1'b0;
    resend_count.delete();
    resend_cycles.delete();
    nak_open.delete();
    nak_live.delete();
    timer_live.delete();
    nak_deliveries.delete();
    peer_rel = 0;
    peer_top = 0;
    peer_held.delete();
    peer_naks.delete();
    fwd_q.delete();
    rev_q.delete();
    fwd_drop.delete();
  endtask

  // Per-cycle monitor, channel and driver
  task automatic monitor();
    // Event pulses and the ACK point
    if (flit_sent !== (tx_half.valid && !tx_half.second)) begin
      fail("flit_sent does not mark the first half");
    end
    if (nak_received !== (rx_prev.valid && rx_prev.header.ack_type == AckNak)) begin
      fail("nak_received does not follow rx_ctl");
    end
    if (int'(ack_point) != wrap(tb_ack)) begin
      fail($sformatf("ack_point %0d, expected %0d", ack_point, wrap(tb_ack)));
    end
    // Halves back to back
    if (have_first && !(tx_half.valid && tx_half.second)) begin
      fail("first half not followed by its second half");
    end
    if (!have_first && tx_half.valid && tx_half.second) begin
      fail("second half without a first half");
    end
    if (tx_half.valid && !tx_half.second) begin
      if (!link_prev.flit_enable) begin
        fail("flit started while flit_enable was low");
      end
      first_data = tx_half.data;
      have_first = 1'b1;
      check_header(lmg_header_t'(tx_half.data[HeaderBytes*8-1:0]));
      if (replay !== (cur_data && cur_resend)) begin
        fail("replay pulse does not match the flit");
      end
    end else begin
      if (replay) begin
        fail("replay pulse without a flit");
      end
      if (nak_taken) begin
        fail("nak_taken without a header");
      end
      if (tx_half.valid && tx_half.second) begin
        finish_flit(tx_half.data);
        have_first = 1'b0;
      end
    end

    // Go-back-N, timer and retrain pulses
    if (go_back_n) begin
      gbn_cycles.push_back(cyc);
      total_gbn++;
      pass_active = 1'b1;
      pass_from   = cyc + 2;
      pass_last   = ack_at(cyc - 2) - 1;
      nak_open.delete();
      nak_live.delete();
      timer_live.delete();
      $display("[%0d] go-back-N from %0d to %0d", cyc, ack_at(cyc - 2), tx_new_max);
    end
    if (timer_expiry) begin
      expiry_cycles.push_back(cyc);
      total_expiry++;
      timer_live[ack_at(cyc-1)] = 1'b1;
    end
    if (retrain_request) begin
      retrain_cycles.push_back(cyc);
      if (!timer_expiry) begin
        fail("retrain_request without a timer expiry");
      end
    end
  endtask

  task automatic channels();
    inject_item_t inject;
    rev_item_t    item;
    int           x;

    // Flits reaching the peer
    while (fwd_q.size() > 0 && fwd_q[0].due <= cyc) begin
      peer_receive(fwd_q.pop_front());
    end

    // Peer headers, one per flit slot
    if (link_up && (cyc % 2 == peer_phase)) begin
      peer_header();
    end

    // Headers reaching the DUT
    rx_ctl = '0;
    if (rev_q.size() > 0 && rev_q[0].due <= cyc) begin
      item = rev_q.pop_front();
      rx_ctl.valid = 1'b1;
      rx_ctl.header = item.header;
      if (item.nak) begin
        x = item.abs_seq;
        nak_deliveries[x].push_back(cyc);
        if (!pass_active && cyc != pass_end && x >= tb_ack && x <= tx_new_max) begin
          nak_live[x] = 1'b1;
        end
        if (!nak_open.exists(
                x
            ) && x >= tb_ack && x <= tx_new_max && !pass_active && ctl_data_enable && !renak_mode &&
                !resend_cycles.exists(
                x
            )) begin
          nak_open[x]  = cyc;
          nak_quiet[x] = (nak_open.size() == 1);
        end
      end else if (item.abs_seq > tb_ack) begin
        tb_ack = item.abs_seq;
        foreach (nak_open[k]) begin
          if (k < tb_ack) begin
            nak_open.delete(k);
          end
        end
      end
    end else if (inject_q.size() > 0) begin
      inject = inject_q.pop_front();
      rx_ctl.valid = 1'b1;
      rx_ctl.header = inject.header;
      if (inject.header.ack_type == AckNak && !pass_active && cyc != pass_end &&
          inject.abs_seq >= tb_ack && inject.abs_seq <= tx_new_max) begin
        nak_live[int'(inject.abs_seq)] = 1'b1;
      end
      if (inject.track) begin
        nak_open[inject.abs_seq]  = cyc;
        nak_quiet[inject.abs_seq] = 1'b1;
        nak_deliveries[inject.abs_seq].push_back(cyc);
      end
    end
    ack_hist[cyc%HistDepth] = tb_ack;
  endtask

  task automatic drive();
    // Link controls and pulses
    link = '0;
    link.state = LinkActive;
    link.flit_enable = ctl_flit_enable;
    link.data_enable = ctl_data_enable;
    link.resync = ctl_resync;
    if (rewind_req != rewind_done) begin
      rewind_done = rewind_req;
      link.rewind = 1'b1;
      rewind_cycles.push_back(cyc);
      pass_active = 1'b1;
      pass_from   = cyc + 1;
      pass_last   = ack_at(cyc - 1) - 1;
      nak_open.delete();
      nak_live.delete();
      timer_live.delete();
      $display("[%0d] rewind to %0d, newest %0d", cyc, ack_at(cyc - 1), tx_new_max);
    end
    if (reinit_req != reinit_done) begin
      reinit_done = reinit_req;
      link.reinit = 1'b1;
      model_reinit();
      rx_ctl = '0;
      $display("[%0d] re-initialization", cyc);
    end
    if (ctl_flit_enable != link_up) begin
      link_up = ctl_flit_enable;
      if (!link_up) begin
        fwd_q.delete();
        rev_q.delete();
      end
    end

    ctrl = '0;
    ctrl.replay_period = 16'(ctl_period);
    ctrl.replay_limit = 8'(ctl_limit);

    // Own receive state, the release pointer moving in half the cycles; a NAK offer waits
    // until taken
    if (chance(5000)) adv.ack_seq = SeqBits'($urandom);
    for (int v = 0; v < NumVcs; v++) begin
      adv.credit_limit[v] = CreditBits'($urandom);
    end
    if (nak_taken) begin
      offer_nak = 1'b0;
      naks_taken++;
    end
    if (!offer_nak && chance(3000)) begin
      offer_nak = 1'b1;
      offer_nak_seq = SeqBits'($urandom);
    end
    adv.nak_valid = offer_nak;
    adv.nak_seq   = offer_nak_seq;

    // New flits, held until accepted
    if (!src_offering && src_next < src_limit && chance(src_valid_pct * 100)) begin
      src_offering = 1'b1;
      src_body[src_next] = random_body();
    end
    new_flit.valid = src_offering;
    new_flit.seq   = SeqBits'(src_next);
    new_flit.body  = src_offering ? src_body[src_next] : random_body();
  endtask

  initial begin
    new_flit = '0;
    rx_ctl = '0;
    adv = '0;
    link = '0;
    ctrl = '0;
    link_prev = '0;
    adv_prev = '0;
    rx_prev = '0;
    for (int i = 0; i < HistDepth; i++) begin
      ack_hist[i] = 0;
    end
    forever begin
      @(negedge clk);
      if (cyc > WatchdogCycles) begin
        fail("watchdog expired");
      end
      if (rst_n) begin
        monitor();
        channels();
        drive();
        link_prev = link;
        adv_prev  = adv;
        rx_prev   = rx_ctl;
        #1;
        if (new_flit.valid && new_ready) begin
          accept_cycle[src_next] = cyc;
          src_next++;
          src_offering = 1'b0;
        end
      end
    end
  end

  // Scenario helpers
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_drained(input string what, input int timeout);
    int start;
    start = cyc;
    while (!(src_next == src_limit && !src_offering && peer_rel == src_limit &&
             tb_ack == src_limit)) begin
      @(posedge clk);
      if (cyc - start > timeout) begin
        fail($sformatf(
             "%s: not drained after %0d cycles (sent %0d of %0d, peer release %0d, ack %0d)",
             what,
             timeout,
             src_next,
             src_limit,
             peer_rel,
             tb_ack
             ));
      end
    end
    if (tx_new_max + 1 != src_limit) begin
      fail($sformatf("%s: %0d new flits sent, %0d accepted", what, tx_new_max + 1, src_limit));
    end
  endtask

  task automatic begin_scenario(input string name);
    $display("[%0d] scenario %s", cyc, name);
    gbn_cycles.delete();
    expiry_cycles.delete();
    retrain_cycles.delete();
    nak_lat.delete();
    quiet_lat.delete();
    nak_quiet.delete();
    replay_order.delete();
    nak_deliveries.delete();
    resend_count.delete();
    resend_cycles.delete();
  endtask

  task automatic end_scenario(input string name);
    string line;
    line = $sformatf(
        "[%0d] %s done: go-back-N %0d, expiries %0d",
        cyc,
        name,
        gbn_cycles.size(),
        expiry_cycles.size()
    );
    if (quiet_lat.size() > 0) begin
      line = {
        line,
        $sformatf(
            ", NAK to replay %0d..%0d cycles over %0d",
            list_min(
                quiet_lat
            ),
            list_max(
                quiet_lat
            ),
            quiet_lat.size()
        )
      };
    end
    if (nak_lat.size() > quiet_lat.size()) begin
      line = {line, $sformatf(", behind other NAKs up to %0d", list_max(nak_lat))};
    end
    $display("%s", line);
    foreach (quiet_lat[i]) begin
      if (quiet_lat[i] > NakLatencyBudget) begin
        fail($sformatf(
             "%s: NAK to replay took %0d cycles, budget %0d", name, quiet_lat[i], NakLatencyBudget
             ));
      end
      all_quiet_lat.push_back(quiet_lat[i]);
    end
    foreach (nak_lat[i]) begin
      all_nak_lat.push_back(nak_lat[i]);
    end
  endtask

  task automatic send_flits(input int count);
    src_limit = src_next + count;
  endtask

  function automatic int list_max(input int q[$]);
    int m;
    m = 0;
    foreach (q[i]) begin
      m = (q[i] > m) ? q[i] : m;
    end
    return m;
  endfunction

  function automatic int list_min(input int q[$]);
    int m;
    m = 1 << 30;
    foreach (q[i]) begin
      m = (q[i] < m) ? q[i] : m;
    end
    return m;
  endfunction

  function automatic real list_mean(input int q[$]);
    int sum;
    sum = 0;
    foreach (q[i]) begin
      sum += q[i];
    end
    return (q.size() > 0) ? real'(sum) / q.size() : 0.0;
  endfunction

  function automatic int count_between(input int q[$], input int lo, input int hi);
    int n;
    n = 0;
    foreach (q[i]) begin
      if (q[i] > lo && q[i] < hi) begin
        n++;
      end
    end
    return n;
  endfunction

  task automatic expect_gbn(input string what, input int count);
    if (gbn_cycles.size() != count) begin
      fail($sformatf("%s: %0d go-back-N passes, expected %0d", what, gbn_cycles.size(), count));
    end
  endtask

  // Scenarios
  task automatic scenario_basic();
    begin_scenario("basic");
    src_valid_pct = 100;
    send_flits(300);
    wait_drained("basic", 3000);
    src_valid_pct = 40;
    send_flits(200);
    wait_drained("basic with gaps", 4000);
    expect_gbn("basic", 0);
    if (resend_cycles.size() != 0 || expiry_cycles.size() != 0) begin
      fail("basic: replays or expiries without errors");
    end
    end_scenario("basic");
  endtask

  task automatic scenario_single_nak();
    int base;
    begin_scenario("single NAK");
    src_valid_pct = 100;
    for (int k = 0; k < 8; k++) begin
      base = src_next;
      peer_phase = k % 2;
      fwd_drop[base+10+k] = 1;
      send_flits(40);
      wait_drained("single NAK", 2000);
      if (!resend_count.exists(base + 10 + k) || resend_count[base+10+k] != 1) begin
        fail($sformatf("single NAK: flit %0d not resent exactly once", base + 10 + k));
      end
      src_valid_pct = (k % 4 < 2) ? 60 : 100;
    end
    peer_phase = 0;
    expect_gbn("single NAK", 0);
    if (quiet_lat.size() != 8) begin
      fail($sformatf("single NAK: %0d latencies measured", quiet_lat.size()));
    end
    end_scenario("single NAK");
  endtask

  task automatic scenario_burst(input int length, input int exp_gbn);
    int base;
    int ninth;
    string name;
    name = $sformatf("burst of %0d", length);
    begin_scenario(name);
    src_valid_pct = 100;
    base = src_next + 20;
    for (int i = 0; i < length; i++) begin
      fwd_drop[base+i] = 1;
    end
    send_flits(length + 60);
    wait_drained(name, 4000);
    if (exp_gbn >= 0) begin
      expect_gbn(name, exp_gbn);
    end else if (gbn_cycles.size() < 1) begin
      fail($sformatf("%s: no go-back-N", name));
    end
    if (length > NakQueueDepth) begin
      // Go-back-N must start on the ninth NAK delivered
      ninth = nak_deliveries[base+NakQueueDepth][0];
      if (gbn_cycles[0] != ninth + 1) begin
        fail($sformatf(
             "%s: go-back-N at %0d, ninth NAK delivered at %0d", name, gbn_cycles[0], ninth));
      end
    end
    end_scenario(name);
  endtask

  task automatic scenario_three_replays_timer();
    int s;
    begin_scenario("third replay lost, timer");
    src_valid_pct = 100;
    s = src_next + 10;
    fwd_drop[s] = 1 + MaxReplays;
    send_flits(30);
    wait_drained("third replay lost, timer", 6000);
    expect_gbn("third replay lost, timer", 1);
    if (expiry_cycles.size() != MaxReplays) begin
      fail($sformatf("three replays: %0d expiries, expected %0d", expiry_cycles.size(), MaxReplays
           ));
    end
    if (count_between(resend_cycles[s], 0, gbn_cycles[0]) != MaxReplays) begin
      fail($sformatf(
           "three replays: %0d selective replays of %0d before go-back-N",
           count_between(
               resend_cycles[s], 0, gbn_cycles[0]
           ),
           s
           ));
    end
    if (gbn_cycles[0] - expiry_cycles[MaxReplays-1] > 2 ||
        gbn_cycles[0] <= expiry_cycles[MaxReplays-1]) begin
      fail("three replays: go-back-N does not follow the third expiry");
    end
    // The timer restarts on every replay of the flit at the ACK point
    for (int k = 0; k < MaxReplays; k++) begin
      if (expiry_cycles[k] - resend_cycles[s][k] < ctl_period ||
          expiry_cycles[k] - resend_cycles[s][k] > ctl_period + 2) begin
        fail($sformatf(
             "three replays: expiry %0d came %0d cycles after replay %0d, period %0d",
             k + 1,
             expiry_cycles[k] - resend_cycles[s][k],
             k + 1,
             ctl_period
             ));
      end
    end
    // The pass starts at the failed flit
    if (resend_cycles[s].size() != MaxReplays + 1) begin
      fail("three replays: pass did not resend the failed flit");
    end
    end_scenario("third replay lost, timer");
  endtask

  task automatic scenario_three_replays_nak();
    int s;
    string name;
    name = "third replay lost, NAK";
    begin_scenario(name);
    renak_mode = 1'b1;
    src_valid_pct = 100;
    s = src_next + 10;
    fwd_drop[s] = 1 + MaxReplays;
    send_flits(30);
    wait_drained(name, 6000);
    renak_mode = 1'b0;
    expect_gbn(name, 1);
    if (nak_deliveries[s].size() < MaxReplays + 1) begin
      fail($sformatf("%s: %0d NAKs of %0d delivered", name, nak_deliveries[s].size(), s));
    end
    if (gbn_cycles[0] != nak_deliveries[s][MaxReplays] + 1) begin
      fail($sformatf(
           "%s: go-back-N at %0d, fourth NAK at %0d",
           name,
           gbn_cycles[0],
           nak_deliveries[s][MaxReplays]
           ));
    end
    // A NAK of a queued flit adds no replay; the timer drives the second and third
    if (count_between(expiry_cycles, 0, gbn_cycles[0]) != MaxReplays - 1) begin
      fail($sformatf(
           "%s: %0d expiries before go-back-N", name, count_between(expiry_cycles, 0, gbn_cycles[0])
           ));
    end
    for (int r = 1; r < MaxReplays; r++) begin
      if (resend_cycles[s][r] < expiry_cycles[r-1]) begin
        fail($sformatf("%s: replay %0d of %0d came before the timer", name, r + 1, s));
      end
    end
    end_scenario(name);
  endtask

  task automatic scenario_lost_after_pass();
    int s;
    string name;
    name = "replay lost again after go-back-N";
    begin_scenario(name);
    src_valid_pct = 100;
    s = src_next + 10;
    fwd_drop[s] = 2 + MaxReplays;
    send_flits(30);
    wait_drained(name, 8000);
    // Go-back-N clears the replay counts, so the next expiry replays the flit
    expect_gbn(name, 1);
    if (expiry_cycles.size() != MaxReplays + 1 || resend_count[s] != MaxReplays + 2) begin
      fail($sformatf(
           "%s: %0d expiries, %0d resends of %0d", name, expiry_cycles.size(), resend_count[s], s));
    end
    end_scenario(name);
  endtask

  task automatic scenario_oldest_first();
    int a;
    string name;
    name = "oldest NAK first";
    begin_scenario(name);
    ctl_period = 4000;
    src_valid_pct = 100;
    send_flits(20);
    wait_cycles(30);
    rev_block = 1'b1;
    wait_cycles(40);
    a = tb_ack;
    if (tx_new_max - a < 8) begin
      fail($sformatf("%s: too few flits outstanding", name));
    end
    ctl_data_enable = 1'b0;
    wait_cycles(4);
    inject_q.push_back('{header: make_header(AckNak, SeqBits'(a + 6)), track: 1'b0,
                       abs_seq: a + 6});
    inject_q.push_back('{header: make_header(AckNak, SeqBits'(a + 2)), track: 1'b0,
                       abs_seq: a + 2});
    inject_q.push_back('{header: make_header(AckNak, SeqBits'(a + 4)), track: 1'b0,
                       abs_seq: a + 4});
    wait_cycles(10);
    ctl_data_enable = 1'b1;
    wait_cycles(30);
    if (replay_order.size() != 3 || replay_order[0] != a + 2 || replay_order[1] != a + 4 ||
        replay_order[2] != a + 6) begin
      fail($sformatf(
           "%s: replays %p, expected %0d, %0d, %0d", name, replay_order, a + 2, a + 4, a + 6));
    end
    rev_block = 1'b0;
    wait_drained(name, 2000);
    ctl_period = DefaultPeriod;
    end_scenario(name);
  endtask

  task automatic scenario_lost_nak();
    int s;
    begin_scenario("lost NAK");
    src_valid_pct = 100;
    s = src_next + 12;
    fwd_drop[s] = 1;
    rev_drop_nak_abs = s;
    send_flits(30);
    wait_drained("lost NAK", 3000);
    expect_gbn("lost NAK", 0);
    if (expiry_cycles.size() != 1 || resend_count[s] != 1) begin
      fail($sformatf("lost NAK: %0d expiries, %0d replays", expiry_cycles.size(), resend_count[s]));
    end
    if (resend_cycles[s][0] < expiry_cycles[0] || resend_cycles[s][0] > expiry_cycles[0] + 6) begin
      fail("lost NAK: replay does not follow the expiry");
    end
    $display("[%0d] lost NAK: expiry at %0d, replay at %0d", cyc, expiry_cycles[0],
             resend_cycles[s][0]);
    end_scenario("lost NAK");
  endtask

  task automatic scenario_lost_acks();
    int a;
    begin_scenario("lost ACKs");
    src_valid_pct = 100;
    send_flits(20);
    wait_cycles(30);
    rev_block = 1'b1;
    wait_cycles(300);
    a = tb_ack;
    rev_block = 1'b0;
    wait_drained("lost ACKs", 2000);
    expect_gbn("lost ACKs", 0);
    if (expiry_cycles.size() != 2 || resend_count[a] != 2) begin
      fail($sformatf(
           "lost ACKs: %0d expiries, %0d replays of the ACK point",
           expiry_cycles.size(),
           resend_count.exists(
               a
           ) ? resend_count[a] : 0
           ));
    end
    if (expiry_cycles[1] - resend_cycles[a][0] < ctl_period ||
        expiry_cycles[1] - resend_cycles[a][0] > ctl_period + 2) begin
      fail($sformatf(
           "lost ACKs: second expiry %0d cycles after the replay, period %0d",
           expiry_cycles[1] - resend_cycles[a][0],
           ctl_period
           ));
    end
    end_scenario("lost ACKs");
  endtask

  task automatic scenario_progress_limit();
    string name;
    name = "progress limit";
    begin_scenario(name);
    ctl_period = 64;
    ctl_limit = 3;
    src_valid_pct = 100;
    send_flits(20);
    wait_cycles(30);
    rev_block = 1'b1;
    wait_cycles(64 * 3 + 30);
    rev_block = 1'b0;
    wait_drained(name, 2000);
    if (expiry_cycles.size() != 3 || retrain_cycles.size() != 1 ||
        retrain_cycles[0] != expiry_cycles[2]) begin
      fail($sformatf(
           "%s: %0d expiries, %0d retrain requests",
           name,
           expiry_cycles.size(),
           retrain_cycles.size()
           ));
    end
    expect_gbn(name, 0);
    ctl_period = DefaultPeriod;
    ctl_limit  = DefaultLimit;
    end_scenario(name);
  endtask

  task automatic scenario_window_full();
    begin_scenario("window full");
    ctl_period = 4000;
    max_outstanding = 0;
    src_valid_pct = 100;
    send_flits(400);
    wait_cycles(20);
    rev_block = 1'b1;
    wait_cycles(900);
    if (max_outstanding != WindowFlits || tx_new_max + 1 - tb_ack != WindowFlits) begin
      fail($sformatf("window full: at most %0d outstanding", max_outstanding));
    end
    rev_block = 1'b0;
    wait_drained("window full", 3000);
    expect_gbn("window full", 0);
    ctl_period = DefaultPeriod;
    end_scenario("window full");
  endtask

  task automatic scenario_out_of_window();
    int replays;
    int newest;
    begin_scenario("out-of-window ACK and NAK");
    ctl_period = 4000;
    src_valid_pct = 100;
    send_flits(20);
    wait_cycles(30);
    rev_block = 1'b1;
    wait_cycles(60);
    newest = tx_new_max;
    if (newest + 1 - tb_ack < 4) begin
      fail("out-of-window: too few flits outstanding");
    end
    replays = resend_total;
    inject_q.push_back('{header: make_header(AckAck, SeqBits'(tb_ack - 5)), track: 1'b0,
                       abs_seq: tb_ack - 5});
    inject_q.push_back('{header: make_header(AckAck, SeqBits'(newest + 3)), track: 1'b0,
                       abs_seq: newest + 3});
    inject_q.push_back('{header: make_header(AckNak, SeqBits'(newest + 1)), track: 1'b0,
                       abs_seq: newest + 1});
    inject_q.push_back('{header: make_header(AckNak, SeqBits'(tb_ack - 1)), track: 1'b0,
                       abs_seq: tb_ack - 1});
    wait_cycles(30);
    if (resend_total != replays) begin
      fail("out-of-window: a NAK outside the window caused a replay");
    end
    inject_q.push_back('{header: make_header(AckNak, SeqBits'(tb_ack + 1)), track: 1'b1,
                       abs_seq: tb_ack + 1});
    wait_cycles(20);
    if (resend_total != replays + 1 || quiet_lat.size() != 1) begin
      fail("out-of-window: an in-window NAK was not replayed in time");
    end
    inject_q.push_back('{header: make_header(AckNak, SeqBits'(tb_ack + 1)), track: 1'b0,
                       abs_seq: tb_ack + 1});
    wait_cycles(30);
    if (resend_total != replays + 1) begin
      fail("out-of-window: a NAK of a queued flit was replayed again");
    end
    rev_block = 1'b0;
    wait_drained("out-of-window", 2000);
    ctl_period = DefaultPeriod;
    end_scenario("out-of-window ACK and NAK");
  endtask

  task automatic scenario_rewind();
    int first;
    begin_scenario("rewind");
    src_valid_pct   = 100;
    fwd_drop_per10k = 300;
    send_flits(400);
    wait_cycles(300);
    fwd_drop_per10k = 0;

    // Retrain in mid-traffic: the link drops, then resyncs with null flits
    ctl_flit_enable = 1'b0;
    ctl_data_enable = 1'b0;
    wait_cycles(40);
    ctl_flit_enable = 1'b1;
    ctl_resync = 1'b1;
    wait_cycles(60);
    first = rewind_cycles.size();
    rewind_req++;
    ctl_data_enable = 1'b1;
    ctl_resync = 1'b0;
    wait_drained("rewind", 6000);
    if (rewind_cycles.size() != first + 1) begin
      fail("rewind: pulse not driven");
    end
    end_scenario("rewind");
  endtask

  task automatic scenario_reinit();
    begin_scenario("re-initialization");
    src_valid_pct   = 100;
    fwd_drop_per10k = 200;
    send_flits(200);
    wait_cycles(150);
    fwd_drop_per10k = 0;
    ctl_flit_enable = 1'b0;
    ctl_data_enable = 1'b0;
    wait_cycles(20);

    // The pulse comes in the first resync cycle
    ctl_flit_enable = 1'b1;
    ctl_resync = 1'b1;
    reinit_req++;
    wait_cycles(20);
    ctl_data_enable = 1'b1;
    ctl_resync = 1'b0;
    send_flits(150);
    wait_drained("re-initialization", 3000);
    end_scenario("re-initialization");
  endtask

  task automatic scenario_random(input int flits, input int fwd_per10k, input int rev_per10k);
    string name;
    name = $sformatf("random, loss %0d/%0d per 10k", fwd_per10k, rev_per10k);
    begin_scenario(name);
    fwd_drop_per10k = fwd_per10k;
    rev_drop_per10k = rev_per10k;
    src_valid_pct = 85;
    rev_jitter = 1'b1;
    send_flits(flits);
    while (src_next < src_limit) begin
      wait_cycles(1);
    end
    fwd_drop_per10k = 0;
    rev_drop_per10k = 0;
    wait_drained(name, 20000);
    rev_jitter = 1'b0;
    end_scenario(name);
  endtask

  initial begin
    $display("tb_replay: start, channel delay %0d/%0d cycles", FwdDelay, RevDelay);
    rst_n = 1'b0;
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(10);

    // Resync with null flits, then data
    ctl_flit_enable = 1'b1;
    ctl_resync = 1'b1;
    wait_cycles(20);
    ctl_data_enable = 1'b1;
    ctl_resync = 1'b0;

    scenario_basic();
    scenario_single_nak();
    scenario_burst(NakQueueDepth, 0);
    scenario_burst(NakQueueDepth + 1, 1);
    scenario_burst(12, -1);
    scenario_burst(40, -1);
    scenario_three_replays_timer();
    scenario_three_replays_nak();
    scenario_lost_after_pass();
    scenario_oldest_first();
    scenario_lost_nak();
    scenario_lost_acks();
    scenario_progress_limit();
    scenario_window_full();
    scenario_out_of_window();
    scenario_rewind();
    scenario_reinit();
    scenario_random(3000, 100, 100);
    scenario_random(3000, 10, 0);

    $display("tb_replay: %0d new flits, %0d resends, %0d null flits, %0d go-back-N, %0d expiries",
             new_count, resend_total, null_count, total_gbn, total_expiry);
    $display("tb_replay: new flit accepted to first half out: 1 cycle, checked on all %0d",
             new_count);
    $display(
        "tb_replay: NAK received to replay first half out: %0d..%0d cycles, mean %0.2f over %0d",
        list_min(all_quiet_lat), list_max(all_quiet_lat), list_mean(all_quiet_lat),
        all_quiet_lat.size());
    $display("tb_replay: NAK received to replay behind other NAKs: up to %0d cycles over %0d",
             list_max(all_nak_lat), all_nak_lat.size());
    $display("tb_replay: %0d NAK offers taken, %0d duplicates discarded by the peer", naks_taken,
             peer_dups);
    $display("tb_replay: %0d NAK headers after a NAK header with no ACK due, NAK held back %0d times for a due ACK and %0d times in resync",
             nak_after_nak, nak_held_ack_due, nak_held_resync);
    if (nak_after_nak == 0 || nak_held_ack_due == 0 || nak_held_resync == 0) begin
      fail("the NAK header rule was not exercised in every case");
    end
    $display("PASS tb_replay");
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
