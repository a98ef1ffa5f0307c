// Gate-level test of the replay unit

`timescale 1ns / 1ps

module tb_gate_replay;

  localparam string TestName = "tb_gate_replay";

  // Widths and fields of the port structs, low bit first
  localparam int SeqBits = 10;
  localparam int NumSlots = 14;
  localparam int SlotBits = 128;
  localparam int DescBits = 5;
  localparam int SlotsLsb = 0;
  localparam int DescLsb = SlotsLsb + NumSlots * SlotBits;
  localparam int CutLsb = DescLsb + NumSlots * DescBits;
  localparam int KeySlotBit = CutLsb + 3;
  localparam int BodyBits = KeySlotBit + 1;
  localparam int NewFlitWidth = BodyBits + SeqBits + 1;
  localparam int HeaderBits = 48;
  localparam int RxCtlWidth = HeaderBits + 1;
  localparam int CreditBits = 13;
  localparam int NumVcs = 4;
  localparam int AdvWidth = 2 * SeqBits + 1 + NumVcs * CreditBits;
  localparam int LinkWidth = 10;
  localparam int CtrlWidth = 113;
  localparam int ReplayLimitLsb = 69;
  localparam int ReplayPeriodLsb = 77;
  localparam int EnableBit = 112;
  localparam int HalfBits = 1024;
  localparam int HalfWidth = HalfBits + 2;

  // Header fields
  localparam int AckTypeLsb = 13;
  localparam int AckSeqLsb = 15;
  localparam int CreditVcLsb = 25;
  localparam int CreditLimitLsb = 27;
  localparam logic [1:0] AckAck = 2'd1;
  localparam logic [1:0] AckNak = 2'd2;

  // Link control fields
  localparam logic [2:0] LinkActive = 3'd3;
  localparam int FlitEnableBit = 6;
  localparam int DataEnableBit = 5;

  // Test settings
  localparam int ReplayPeriod = 100;
  localparam int OwnAck = 77;
  localparam int NumFirstFlits = 6;
  localparam int AckFirst = 3;
  localparam int NakSeq = 4;
  localparam int ResetCycles = 4;
  localparam int TimeoutCycles = 3000;

  logic                    clk;
  logic                    rst_n;
  logic [NewFlitWidth-1:0] new_flit;
  logic                    new_ready;
  logic [  RxCtlWidth-1:0] rx_ctl;
  logic [    AdvWidth-1:0] adv;
  logic                    nak_taken;
  logic [   LinkWidth-1:0] link;
  logic [   CtrlWidth-1:0] ctrl;
  logic [   HalfWidth-1:0] tx_half;
  logic [     SeqBits-1:0] ack_point;
  logic                    retrain_request;
  logic                    flit_sent;
  logic                    replay;
  logic                    go_back_n;
  logic                    timer_expiry;
  logic                    nak_received;

  lmg_replay dut (
      .clk(clk),
      .rst_n(rst_n),
      .new_flit(new_flit),
      .new_ready(new_ready),
      .rx_ctl(rx_ctl),
      .adv(adv),
      .nak_taken(nak_taken),
      .link(link),
      .ctrl(ctrl),
      .tx_half(tx_half),
      .ack_point(ack_point),
      .retrain_request(retrain_request),
      .flit_sent(flit_sent),
      .replay(replay),
      .go_back_n(go_back_n),
      .timer_expiry(timer_expiry),
      .nak_received(nak_received)
  );

  `include "gate_known.svh"

  // Check the control outputs every cycle from the first reset edge on
  logic checking = 1'b0;

  always @(negedge clk) begin
    if (checking) begin
      check_known(0, "new_ready", $isunknown(new_ready), cycle);
      check_known(1, "nak_taken", $isunknown(nak_taken), cycle);
      check_known(2, "tx_half.valid", $isunknown(tx_half[HalfWidth-1]), cycle);
      check_known(3, "tx_half.second", $isunknown(tx_half[HalfWidth-2]), cycle);
      check_known(4, "ack_point", $isunknown(ack_point), cycle);
      check_known(5, "retrain_request", $isunknown(retrain_request), cycle);
      check_known(6, "flit_sent", $isunknown(flit_sent), cycle);
      check_known(7, "replay", $isunknown(replay), cycle);
      check_known(8, "go_back_n", $isunknown(go_back_n), cycle);
      check_known(9, "timer_expiry", $isunknown(timer_expiry), cycle);
      check_known(10, "nak_received", $isunknown(nak_received), cycle);
    end
  end

  // Flits accepted by the unit, by sequence
  logic [BodyBits-1:0] sent_body[1024];
  integer accepted = 0;

  // Counts of what the monitor saw
  integer data_flits = 0;
  integer null_flits = 0;
  integer replays = 0;
  integer replays_of[1024];
  integer replay_cycle[1024];
  integer expiries = 0;
  integer expiry_cycle = 0;
  integer naks_received = 0;
  integer passes = 0;
  integer retrains = 0;
  integer last_credit_vc = -1;

  // Decode every flit on tx_half
  logic [HalfBits-1:0] first_half;
  logic                first_is_replay;
  logic                first_pending = 1'b0;
  logic [2*HalfBits-1:0] flit;
  logic [HeaderBits-1:0] header;
  logic [BodyBits-1:0] body;
  integer seq;
  integer credit_vc;

  always @(negedge clk) begin
    if (checking && rst_n) begin
      // Event pulses and their halves
      if (flit_sent !== (tx_half[HalfWidth-1] === 1'b1 && tx_half[HalfWidth-2] === 1'b0))
        fail($sformatf("flit_sent %b with tx_half valid %b second %b", flit_sent,
                       tx_half[HalfWidth-1], tx_half[HalfWidth-2]));
      if (replay === 1'b1 && !(tx_half[HalfWidth-1] === 1'b1 && tx_half[HalfWidth-2] === 1'b0))
        fail("replay pulse without a first half");
      if (nak_taken === 1'b1) fail("nak_taken with no NAK to advertise");
      if (nak_received === 1'b1) naks_received = naks_received + 1;
      if (go_back_n === 1'b1) passes = passes + 1;
      if (retrain_request === 1'b1) retrains = retrains + 1;
      if (timer_expiry === 1'b1) begin
        expiries = expiries + 1;
        expiry_cycle = cycle;
        $display("%s: cycle %0d: timer expiry", TestName, cycle);
      end

      // Halves back to back
      if (tx_half[HalfWidth-1] === 1'b1 && tx_half[HalfWidth-2] === 1'b0) begin
        if (first_pending) fail("first half not followed by its second half");
        first_half = tx_half[HalfBits-1:0];
        first_is_replay = replay;
        first_pending = 1'b1;
      end else if (tx_half[HalfWidth-1] === 1'b1) begin
        if (!first_pending) fail("second half without a first half");
        first_pending = 1'b0;
        flit = {tx_half[HalfBits-1:0], first_half};
        check_flit(first_is_replay);
      end else if (first_pending) begin
        fail("gap between the halves of a flit");
        first_pending = 1'b0;
      end
    end
  end

  // Check one whole flit against the header rules and the accepted bodies
  task automatic check_flit(input logic is_replay);
    header = flit[HeaderBits-1:0];
    seq = header[SeqBits-1:0];
    credit_vc = header[CreditVcLsb+:2];
    body[SlotsLsb+:7*SlotBits] = flit[128+:7*SlotBits];
    body[SlotsLsb+7*SlotBits+:7*SlotBits] = flit[HalfBits+:7*SlotBits];
    body[DescLsb+:NumSlots*DescBits+3] = flit[48+:NumSlots*DescBits+3];
    body[KeySlotBit] = header[11];

    // Header fields that do not depend on the flit kind
    if (header[12] !== 1'b0) fail($sformatf("flit %0d resync bit set", seq));
    if (header[47:40] !== 8'd0) fail($sformatf("flit %0d reserved header bits %h", seq, header[47:40]));
    if (flit[127:121] !== 7'd0) fail($sformatf("flit %0d reserved descriptor bits %b", seq, flit[127:121]));
    if (flit[2*HalfBits-1-:128] !== 128'd0) fail($sformatf("flit %0d CRC or parity bytes not zero", seq));
    if (header[AckTypeLsb+:2] === AckNak) begin
      fail($sformatf("flit %0d carries a NAK with adv.nak_valid low", seq));
    end else if (header[AckTypeLsb+:2] !== AckAck || header[AckSeqLsb+:SeqBits] !== OwnAck[SeqBits-1:0]) begin
      fail($sformatf("flit %0d ACK field type %0d seq %0d, expected ACK of %0d", seq,
                     header[AckTypeLsb+:2], header[AckSeqLsb+:SeqBits], OwnAck));
    end
    if (header[CreditLimitLsb+:CreditBits] !== adv[credit_vc*CreditBits+:CreditBits])
      fail($sformatf("flit %0d credit limit %0d for VC %0d, expected %0d", seq,
                     header[CreditLimitLsb+:CreditBits], credit_vc,
                     adv[credit_vc*CreditBits+:CreditBits]));
    if (last_credit_vc >= 0 && credit_vc != (last_credit_vc + 1) % NumVcs)
      fail($sformatf("credit VC %0d after %0d", credit_vc, last_credit_vc));
    last_credit_vc = credit_vc;

    // Data flits: a new flit in order, or a replay of an accepted one
    if (header[10] === 1'b1) begin
      if (seq >= accepted) begin
        fail($sformatf("data flit %0d not accepted yet (%0d accepted)", seq, accepted));
      end else if (body !== sent_body[seq]) begin
        fail($sformatf("data flit %0d body differs from the accepted body", seq));
      end
      if (is_replay) begin
        replays = replays + 1;
        replays_of[seq] = replays_of[seq] + 1;
        replay_cycle[seq] = cycle;
        $display("%s: cycle %0d: replay of flit %0d", TestName, cycle, seq);
      end else begin
        if (seq != data_flits) fail($sformatf("new flit %0d, expected %0d", seq, data_flits));
        data_flits = data_flits + 1;
        $display("%s: cycle %0d: data flit %0d", TestName, cycle, seq);
      end
    end else begin
      if (is_replay) fail("replay pulse with a null flit");
      if (seq != data_flits) fail($sformatf("null flit sequence %0d, expected %0d", seq, data_flits));
      if (header[11] !== 1'b0) fail("null flit with key slot set");
      null_flits = null_flits + 1;
    end
  endtask

  // Stop at the cycle limit
  always @(posedge clk) begin
    if (cycle > TimeoutCycles) begin
      $display("%s: ERROR time-out after %0d cycles", TestName, cycle);
      report_known();
      $display("FAIL %s", TestName);
      $finish;
    end
  end

  // Offer one new flit until the unit takes it
  integer seed = 1;

  task automatic offer_flit();
    integer word;
    logic [BodyBits-1:0] value;
    for (word = 0; word < (BodyBits + 31) / 32; word = word + 1) value[word*32+:32] = $random(seed);
    value[KeySlotBit] = 1'b0;
    sent_body[accepted] = value;
    #1 new_flit = {1'b1, accepted[SeqBits-1:0], value};
    forever begin
      @(negedge clk);
      if (new_ready === 1'b1) break;
    end
    @(posedge clk);
    accepted = accepted + 1;
    #1 new_flit[NewFlitWidth-1] = 1'b0;
  endtask

  // Present one header from the peer for one cycle
  task automatic peer_header(input logic [1:0] kind, input integer value);
    #1 rx_ctl = '0;
    rx_ctl[RxCtlWidth-1] = 1'b1;
    rx_ctl[AckTypeLsb+:2] = kind;
    rx_ctl[AckSeqLsb+:SeqBits] = value[SeqBits-1:0];
    @(posedge clk);
    #1 rx_ctl = '0;
  endtask

  // Wait until every accepted flit has been sent once
  task automatic wait_sent();
    while (data_flits < accepted) @(posedge clk);
  endtask

  // Wait for the ACK point and check that it arrives in a few cycles
  task automatic expect_ack_point(input integer value, input integer start);
    integer waited;
    waited = 0;
    while (ack_point !== value[SeqBits-1:0] && waited < 8) begin
      @(negedge clk);
      waited = waited + 1;
    end
    if (ack_point !== value[SeqBits-1:0])
      fail($sformatf("ack_point %0d, expected %0d after the ACK", ack_point, value));
    else $display("%s: cycle %0d: ack_point %0d", TestName, cycle, value);
  endtask

  integer index;
  integer nak_cycle;
  integer sent_cycle;
  integer latency;

  initial begin
    for (index = 0; index < 1024; index = index + 1) replays_of[index] = 0;

    // Inputs: an active link, a replay period of 100 cycles, no retrain limit
    new_flit = '0;
    rx_ctl = '0;
    adv = '0;
    adv[AdvWidth-1-:SeqBits] = OwnAck[SeqBits-1:0];
    for (index = 0; index < NumVcs; index = index + 1)
      adv[index*CreditBits+:CreditBits] = 13'd2048 + 13'd100 * index;
    ctrl = '0;
    ctrl[EnableBit] = 1'b1;
    ctrl[ReplayPeriodLsb+:16] = ReplayPeriod;
    ctrl[ReplayLimitLsb+:8] = 8'd0;
    link = '0;

    // Reset from an unknown state, with every register at X
    rst_n = 1'b0;
    checking = 1'b1;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;
    $display("%s: reset released at cycle %0d", TestName, cycle);
    repeat (4) @(posedge clk);
    if (ack_point !== '0) fail($sformatf("ack_point %0d after reset", ack_point));
    #1 link[LinkWidth-1-:3] = LinkActive;
    link[FlitEnableBit] = 1'b1;
    link[DataEnableBit] = 1'b1;
    repeat (4) @(posedge clk);
    if (unknown_total != 0) $display("%s: ERROR control outputs unknown around reset", TestName);
    else $display("%s: control outputs known through reset", TestName);

    // Send the first flits
    for (index = 0; index < NumFirstFlits; index = index + 1) offer_flit();
    wait_sent();
    $display("%s: %0d flits sent", TestName, data_flits);

    // Acknowledge part of them
    peer_header(AckAck, AckFirst);
    expect_ack_point(AckFirst, cycle);

    // NAK one flit and wait for its replay
    nak_cycle = cycle + 1;
    peer_header(AckNak, NakSeq);
    $display("%s: cycle %0d: NAK of flit %0d", TestName, nak_cycle, NakSeq);
    repeat (12) @(posedge clk);
    if (replays_of[NakSeq] != 1) begin
      fail($sformatf("flit %0d replayed %0d times after its NAK, expected once", NakSeq,
                     replays_of[NakSeq]));
    end else begin
      latency = replay_cycle[NakSeq] + 1 - nak_cycle;
      if (latency < 3 || latency > 4)
        fail($sformatf("NAK to replay took %0d cycles, expected 3 or 4", latency));
      else $display("%s: NAK to replay in %0d cycles", TestName, latency);
    end
    if (naks_received != 1) fail($sformatf("%0d nak_received pulses, expected 1", naks_received));

    // Acknowledge the rest, which empties the window
    peer_header(AckAck, NumFirstFlits);
    expect_ack_point(NumFirstFlits, cycle);

    // Send one more flit and let the replay timer resend it
    offer_flit();
    wait_sent();
    sent_cycle = cycle;
    while (replays_of[NumFirstFlits] == 0 && cycle < sent_cycle + 2 * ReplayPeriod) @(posedge clk);
    if (expiries != 1) fail($sformatf("%0d timer expiries, expected 1", expiries));
    if (replays_of[NumFirstFlits] != 1) begin
      fail($sformatf("flit %0d not replayed by the timer", NumFirstFlits));
    end else begin
      latency = replay_cycle[NumFirstFlits] - sent_cycle;
      $display("%s: timer replay %0d cycles after the send, expiry %0d cycles after it", TestName,
               latency, expiry_cycle - sent_cycle);
      if (expiry_cycle - sent_cycle < ReplayPeriod - 2 || expiry_cycle - sent_cycle > ReplayPeriod + 2)
        fail($sformatf("expiry %0d cycles after the send, expected about %0d",
                       expiry_cycle - sent_cycle, ReplayPeriod));
      if (replay_cycle[NumFirstFlits] - expiry_cycle > 6)
        fail($sformatf("timer replay %0d cycles after the expiry",
                       replay_cycle[NumFirstFlits] - expiry_cycle));
    end

    // Acknowledge it and check that nothing more is resent
    peer_header(AckAck, NumFirstFlits + 1);
    expect_ack_point(NumFirstFlits + 1, cycle);
    repeat (2 * ReplayPeriod) @(posedge clk);
    #1 link = '0;
    repeat (4) @(posedge clk);

    // Check the counts of the whole test
    if (data_flits != NumFirstFlits + 1) fail($sformatf("%0d data flits, expected %0d", data_flits, NumFirstFlits + 1));
    if (replays != 2) fail($sformatf("%0d replays, expected 2", replays));
    if (expiries != 1) fail($sformatf("%0d timer expiries, expected 1", expiries));
    if (naks_received != 1) fail($sformatf("%0d nak_received pulses, expected 1", naks_received));
    if (passes != 0) fail($sformatf("%0d go-back-N passes, expected none", passes));
    if (retrains != 0) fail($sformatf("%0d retrain requests, expected none", retrains));
    if (null_flits == 0) fail("no null flit seen");
    $display("%s: %0d data flits, %0d null flits, %0d replays, %0d expiries", TestName, data_flits,
             null_flits, replays, expiries);

    finish_test();
  end

endmodule
