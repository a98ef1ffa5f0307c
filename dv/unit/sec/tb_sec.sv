// Security unit testbench

module tb_sec;
  import lmg_pkg::*;

  localparam int NumRecords = 1280;
  localparam int NumKeySets = 4;
  localparam int DataSlots = NumSlots - 1;
  localparam int SlotBits = 128;
  localparam int DataBits = DataSlots * SlotBits;
  localparam int RecordBits = 8 + 64 + 80 + 2 * DataBits + 2 * 128;
  localparam int KeySetBits = 256 + 32;
  localparam int WatchdogCycles = 200000;
  localparam int FirstSlotOne = 1100;
  localparam int HeldAcross = FirstSlotOne - 10;
  localparam int SentBeforeHeld = 4;
  localparam int FirstAfterReinit = 1240;
  localparam int FirstSameSlot = 1260;
  localparam int BehindWrap = 1020;
  localparam int BehindWrapAfter = 1040;
  localparam int TxReadyPercent = 80;
  localparam int InOrderLatency = 7;

  // Register offsets
  localparam logic [13:0] AddrCtrl = 14'h000;
  localparam logic [13:0] AddrStatus = 14'h004;
  localparam logic [13:0] AddrTagErrors = 14'h008;
  localparam logic [13:0] AddrIrqStatus = 14'h00C;
  localparam logic [13:0] AddrIrqEnable = 14'h010;
  localparam logic [13:0] AddrSlotBase = 14'h100;

  typedef struct {
    logic                    slot;
    logic [63:0]             ext;
    logic [79:0]             desc;
    logic [DataBits-1:0]     plain;
    logic [DataBits-1:0]     cipher;
    logic [127:0]            tag;
    logic [127:0]            tag_mask;
  } record_t;

  typedef struct {
    int index;
    int corrupt;
  } arrival_t;


  logic                   clk;
  logic                   rst_n;
  int unsigned            cycle;
  string                  vector_dir;
  logic [RecordBits-1:0]  record_words [NumRecords];
  logic [KeySetBits-1:0]  key_words    [NumKeySets];
  record_t                records      [NumRecords];

  lmg_link_ctl_t          link;
  lmg_tx_flit_t           tx_in;
  logic                   tx_in_ready;
  lmg_tx_flit_t           tx_out;
  logic                   tx_out_ready;
  lmg_half_t              rx_half;
  lmg_rx_flit_t           rx_in;
  lmg_rx_flit_t           rx_out;
  lmg_rx_flit_t [2:0]     crc_delay;
  logic [HalfBits-1:0]    rx_in_first;
  logic [SeqBits-1:0]     release_seq;
  logic [1:0]             stage_ready;
  logic                   stage_valid;
  lmg_body_t              stage_body;
  logic                   verdict_pass;
  logic                   plain_valid;
  lmg_body_t              plain_body;
  logic                   next_valid;
  logic                   next_slot;
  logic [WindowBits-1:0]  peek_seq;
  logic                   peek_held;
  logic                   peek_slot;
  logic [1:0]             held_slots;
  logic                   nak_valid;
  logic [SeqBits-1:0]     nak_seq;
  lmg_reg_req_t           reg_req;
  lmg_reg_rsp_t           reg_rsp;
  logic                   irq;
  logic                   tag_error;
  logic                   duplicate;

  int                     tx_expect    [$];
  int                     tx_checked;
  int                     rx_checked;
  int                     tag_errors_seen;
  int                     tag_errors_expected;
  logic [SeqBits-1:0]     ack_seq_sent;
  logic                   ack_enable;
  logic [63:0]            rx_next_ext;
  int                     rx_base_index;
  logic [63:0]            rx_base_ext;
  logic [63:0]            rx_last_ext;
  int                     sent_cycle   [bit [63:0]];
  bit                     renak_due    [int];
  int                     renaks_seen;
  int                     replay_queue [$];
  int                     renaks_expected;
  int                     refusals;
  int                     tx_first_cycle;
  int                     tx_latency;
  int                     rx_latency_max;
  int                     rx_latency_min;
  arrival_t               arrivals     [$];
  int                     tag_slots_checked;
  int                     duplicates_seen;
  int                     back_to_back;
  int                     discards_seen;
  int                     burst_mismatches;
  int                     stream_defers;
  int                     held_reads;
  int                     stream_cycles [$];
  int                     stream_span_min;
  int                     slot_key_set [4];

  lmg_sec u_dut (
    .clk         (clk),
    .rst_n       (rst_n),
    .link        (link),
    .tx_in       (tx_in),
    .tx_in_ready (tx_in_ready),
    .tx_out      (tx_out),
    .tx_out_ready(tx_out_ready),
    .rx_half     (rx_half),
    .rx_in       (rx_in),
    .rx_out      (rx_out),
    .stage_valid (stage_valid),
    .stage_body  (stage_body),
    .stage_ready (stage_ready),
    .verdict_pass(verdict_pass),
    .plain_valid (plain_valid),
    .plain_body  (plain_body),
    .next_valid  (next_valid),
    .next_slot   (next_slot),
    .peek_seq    (peek_seq),
    .peek_held   (peek_held),
    .peek_slot   (peek_slot),
    .held_slots  (held_slots),
    .release_seq (release_seq),
    .reg_req     (reg_req),
    .reg_rsp     (reg_rsp),
    .irq         (irq),
    .tag_error   (tag_error)
  );

  // The reorder unit presents flits to the in-order stage and takes its verdicts
  lmg_rx_reorder #(
    .Sec(1'b1)
  ) u_reorder (
    .clk          (clk),
    .rst_n        (rst_n),
    .rx_flit      (rx_out),
    .reinit       (link.reinit),
    .nak_taken    (nak_valid),
      .stage_ready  (stage_ready),
    .out_valid    (stage_valid),
    .out_body     (stage_body),
    .verdict_pass (verdict_pass),
    .peek_seq     (peek_seq),
    .peek_held    (peek_held),
    .peek_slot    (peek_slot),
    .next_valid   (next_valid),
    .next_slot    (next_slot),
    .held_slots   (held_slots),
    .nak_valid    (nak_valid),
    .nak_seq      (nak_seq),
    .release_seq  (release_seq),
    .flit_received(),
    .duplicate    (duplicate),
    .out_of_window(),
    .nak_sent     ()
  );

  // The CRC check hands over each flit three cycles after its second half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_delay <= '0;
    end else begin
      crc_delay[0] <= '{valid: rx_half.valid && rx_half.second, good: 1'b1,
                        data: {rx_half.data, rx_in_first}};
      crc_delay[1] <= crc_delay[0];
      crc_delay[2] <= crc_delay[1];
    end
  end

  always_ff @(posedge clk) begin
    if (rx_half.valid && !rx_half.second) rx_in_first <= rx_half.data;
  end

  assign rx_in = crc_delay[2];

  // Clock and watchdog
  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "tb_sec: watchdog expired at cycle %0d", cycle);
  end

  function automatic logic [SlotBits-1:0] data_slot(input logic [DataBits-1:0] data, input int s);
    return data[SlotBits*s+:SlotBits];
  endfunction

  function automatic int slot_bit(input int s);
    return 8 * ((s < SlotsPerHalf) ? Slot0Offset + s * GranuleBytes
                                   : Slot7Offset + (s - SlotsPerHalf) * GranuleBytes);
  endfunction

  // Register access
  task automatic reg_access(input bit write, input logic [13:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata);
    @(negedge clk);
    reg_req = '{valid: 1'b1, write: write, addr: addr, wdata: wdata, strb: write ? 4'hF : 4'h0};
    @(negedge clk);
    reg_req = '0;
    while (!reg_rsp.valid) @(negedge clk);
    if (reg_rsp.error) $fatal(1, "tb_sec: register error at 0x%03h", addr);
    rdata = reg_rsp.rdata;
  endtask

  // A LOAD that must be refused with PSLVERR and leave the slot as it was
  task automatic refused_load(input int index, input string why);
    logic [13:0] base;
    logic [31:0] value_before;
    logic [31:0] value_after;
    base = AddrSlotBase + 14'(index * 'h40);
    reg_read(base + 14'h24, value_before);
    @(negedge clk);
    reg_req = '{valid: 1'b1, write: 1'b1, addr: base + 14'h24, wdata: 32'h1, strb: 4'hF};
    @(negedge clk);
    reg_req = '0;
    while (!reg_rsp.valid) @(negedge clk);
    if (!reg_rsp.error) $fatal(1, "tb_sec: LOAD of slot index %0d accepted while %s", index, why);
    repeat (4) @(negedge clk);
    reg_read(base + 14'h24, value_after);
    if (value_after !== value_before || value_after[0] !== 1'b1)
      $fatal(1, "tb_sec: refused LOAD of slot index %0d changed it, 0x%h to 0x%h", index, value_before, value_after);
    refusals++;
    $display("tb_sec: cycle %0d LOAD of slot index %0d refused while %s", cycle, index, why);
  endtask

  task automatic reg_write(input logic [13:0] addr, input logic [31:0] wdata);
    logic [31:0] unused;
    reg_access(1'b1, addr, wdata, unused);
  endtask

  task automatic reg_read(input logic [13:0] addr, output logic [31:0] rdata);
    reg_access(1'b0, addr, '0, rdata);
  endtask

  // Load key set k into slot index i (2 * direction + slot)
  task automatic load_key(input int index, input int key_set);
    logic [13:0] base;
    logic [31:0] value;
    int waited;
    base = AddrSlotBase + 14'(index * 'h40);
    for (int w = 0; w < 8; w++) begin
      reg_write(base + 14'(4 * w), key_words[key_set][KeySetBits-1-32*w-:32]);
    end
    reg_write(base + 14'h20, key_words[key_set][31:0]);
    reg_write(base + 14'h24, 32'h1);
    waited = 0;
    do begin
      reg_read(base + 14'h24, value);
      waited++;
      if (waited > 1000) $fatal(1, "tb_sec: key slot %0d never became valid", index);
    end while (value[0] !== 1'b1);
    slot_key_set[index] = key_set;
    $display("tb_sec: cycle %0d key set %0d loaded into slot index %0d", cycle, key_set, index);
  endtask

  // Transmit one record
  task automatic send_tx(input int index);
    int waited;
    @(negedge clk);
    tx_in = '0;
    tx_in.valid = 1'b1;
    tx_in.seq = records[index].ext[SeqBits-1:0];
    tx_in.body.desc = records[index].desc[NumSlots*5-1:0];
    for (int s = 0; s < DataSlots; s++) tx_in.body.slots[s] = data_slot(records[index].plain, s);
    tx_expect.push_back(index);
    #1;
    waited = 0;
    while (!tx_in_ready) begin
      @(negedge clk);
      #1;
      waited++;
      if (waited > 2000) $fatal(1, "tb_sec: record %0d not taken for 2000 cycles", index);
    end
    @(posedge clk);
    #1 tx_in.valid = 1'b0;
  endtask

  // Build a received flit from a record
  function automatic logic [FlitBits-1:0] rx_flit(input int index, input int corrupt);
    logic [FlitBits-1:0] flit;
    lmg_header_t header;
    flit = '0;
    header = '0;
    header.seq = records[index].ext[SeqBits-1:0];
    header.data = 1'b1;
    header.key_slot = records[index].slot;
    header.ack_type = ack_enable ? AckAck : AckNone;
    header.ack_seq = ack_seq_sent;
    header.credit_limit = 13'(index * 7);
    flit[47:0] = header;
    flit[DescOffset*8+:80] = records[index].desc;
    for (int s = 0; s < DataSlots; s++) flit[slot_bit(s)+:SlotBits] = data_slot(records[index].cipher, s);
    flit[slot_bit(TagSlot)+:SlotBits] = records[index].tag;
    if (corrupt == 1) flit[slot_bit(3)+17] = ~flit[slot_bit(3)+17];
    if (corrupt == 2) flit[slot_bit(TagSlot)+100] = ~flit[slot_bit(TagSlot)+100];
    return flit;
  endfunction

  // Send a flit as two halves on consecutive cycles, the way the FEC decoder passes it on
  task automatic send_rx_flit(input logic [FlitBits-1:0] flit, input int index, input bit null_flit,
                              input int corrupt, input int gap);
    bit expect_good;
    lmg_header_t header;
    header = flit_header(flit);
    expect_good = corrupt == 0;
    @(negedge clk);
    rx_half = '{valid: 1'b1, second: 1'b0, data: flit[HalfBits-1:0]};
    @(negedge clk);
    rx_half = '{valid: 1'b1, second: 1'b1, data: flit[FlitBits-1:HalfBits]};
    arrivals.push_back('{index: null_flit ? -1 : index, corrupt: corrupt});
    if (!null_flit && !sent_cycle.exists(records[index].ext)) sent_cycle[records[index].ext] = cycle - 1;
    if (!null_flit && expect_good && (rx_last_ext == '1 || records[index].ext > rx_last_ext))
      rx_last_ext = records[index].ext;
    if (!expect_good) begin
      tag_errors_expected++;
      $display("tb_sec: cycle %0d record %0d sent to fail its tag", cycle, index);
    end
    @(negedge clk);
    rx_half = '0;
    repeat (gap) @(negedge clk);
  endtask

  task automatic send_rx(input int index, input int corrupt, input int gap);
    send_rx_flit(rx_flit(index, corrupt), index, 1'b0, corrupt, gap);
  endtask

  // Send again a flit released before the sequence wrap, once the release point is past the wrap
  task automatic send_behind_wrap(input int index);
    logic [63:0] ext;
    logic [63:0] release_at;
    int dropped_before;
    ext = records[index].ext;
    release_at = u_dut.release_ext;
    if (release_at[63:SeqBits] != ext[63:SeqBits] + 1 || release_at[SeqBits-1:0] >= ext[SeqBits-1:0])
      $fatal(1, "tb_sec: record %0d (extended sequence %0d) is not behind release %0d across the wrap",
             index, ext, release_at);
    $display("tb_sec: cycle %0d record %0d sent again behind release %0d across the wrap", cycle,
             index, release_at);
    dropped_before = duplicates_seen;
    send_rx(index, 0, 0);
    repeat (4) @(negedge clk);
    if (duplicates_seen != dropped_before + 1)
      $fatal(1, "tb_sec: record %0d sent behind the release was not dropped as a duplicate", index);
  endtask

  task automatic send_rx_null(input logic [SeqBits-1:0] seq);
    logic [FlitBits-1:0] flit;
    lmg_header_t header;
    flit = '0;
    header = '0;
    header.seq = seq;
    flit[47:0] = header;
    send_rx_flit(flit, -1, 1'b1, 0, 0);
  endtask

  // Transmit checker
  always @(posedge clk) begin
    if (rst_n && tx_out.valid && tx_out_ready) begin
      int index;
      if (tx_expect.size() == 0) $fatal(1, "tb_sec: unexpected transmit flit seq %0d", tx_out.seq);
      index = tx_expect.pop_front();
      if (tx_out.seq !== records[index].ext[SeqBits-1:0])
        $fatal(1, "tb_sec: record %0d transmit seq %0d", index, tx_out.seq);
      if (tx_out.body.key_slot !== records[index].slot)
        $fatal(1, "tb_sec: record %0d transmit key slot %0b", index, tx_out.body.key_slot);
      if (tx_out.body.desc !== records[index].desc[NumSlots*5-1:0])
        $fatal(1, "tb_sec: record %0d descriptors changed", index);
      for (int s = 0; s < DataSlots; s++) begin
        if (tx_out.body.slots[s] !== data_slot(records[index].cipher, s))
          $fatal(1, "tb_sec: record %0d ciphertext slot %0d\n got %h\n exp %h", index, s,
                 tx_out.body.slots[s], data_slot(records[index].cipher, s));
      end
      if (tx_out.body.slots[TagSlot] !== records[index].tag)
        $fatal(1, "tb_sec: record %0d tag\n got %h\n exp %h", index, tx_out.body.slots[TagSlot],
               records[index].tag);
      tx_checked++;
      if (tx_checked % 200 == 0) $display("tb_sec: cycle %0d %0d transmit flits checked", cycle, tx_checked);
    end
  end

  // Slot 13 of each data flit to the reorder unit holds the tag XOR S, which is E(K, J0) of the
  // package for an intact flit. A flipped ciphertext bit changes S, so those flits are skipped.
  // The extended sequence is defined only within 512 flits of the release point, so a flit
  // further away, which only a stalled receive path lets the testbench send, is skipped too.
  always @(posedge clk) begin
    if (rst_n && rx_out.valid) begin
      arrival_t arrival;
      logic [127:0] expected;
      if (arrivals.size() == 0) $fatal(1, "tb_sec: flit to the reorder unit that was never sent");
      arrival = arrivals.pop_front();
      if (arrival.index >= 0 && rx_out.good && flit_header(rx_out.data).data &&
          arrival.corrupt != 1 && records[arrival.index].ext + 512 > rx_next_ext &&
          records[arrival.index].ext < rx_next_ext + 512) begin
        expected = records[arrival.index].tag_mask;
        if (arrival.corrupt == 2) expected[100] = ~expected[100];
        if (rx_out.data[slot_bit(TagSlot)+:SlotBits] !== expected)
          $fatal(1, "tb_sec: record %0d tag slot to the reorder unit\n got %h\n exp %h",
                 arrival.index, rx_out.data[slot_bit(TagSlot)+:SlotBits], expected);
        tag_slots_checked++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && duplicate) duplicates_seen++;
  end

  // Count presentations on consecutive cycles, failed verdicts that discard the presentation
  // behind them, and key-slot mismatches with flits still held behind the release point
  logic stage_valid_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= stage_valid;
      if (stage_valid && stage_valid_q) back_to_back++;
      if (u_reorder.discard) discards_seen++;
      if (u_dut.u_rx.mismatch && u_reorder.held_q != '0) burst_mismatches++;
      if (u_dut.u_rx.defer_capture) stream_defers++;
      if (u_dut.u_rx.want_read && u_dut.u_rx.read_held) held_reads++;
      if (u_dut.u_rx.ks_valid && u_dut.u_rx.ks_ready) begin
        stream_cycles.push_back(int'(cycle));
        if (stream_cycles.size() > 9) void'(stream_cycles.pop_front());
        if (stream_cycles.size() == 9 && stream_cycles[8] - stream_cycles[0] < stream_span_min)
          stream_span_min = stream_cycles[8] - stream_cycles[0];
      end
    end
  end

  // Transmit latency of the first flit after a key load, handshake to output valid
  always @(posedge clk) begin
    if (rst_n && tx_in.valid && tx_in_ready && tx_first_cycle < 0) tx_first_cycle = cycle;
    if (rst_n && tx_out.valid && tx_first_cycle >= 0 && tx_latency < 0) tx_latency = cycle - tx_first_cycle;
  end

  // Receive checker: flits leave the in-order stage in extended-sequence order with the
  // plaintext of the package
  always @(posedge clk) begin
    if (rst_n && !link.reinit && plain_valid) begin
      int index;
      int latency;
      index = rx_base_index + int'(rx_next_ext - rx_base_ext);
      if (rx_last_ext == '1 || rx_next_ext > rx_last_ext)
        $fatal(1, "tb_sec: delivery past the last flit sent");
      if (plain_body.key_slot !== records[index].slot)
        $fatal(1, "tb_sec: record %0d delivered with key slot %0b", index, plain_body.key_slot);
      if (plain_body.desc[DataSlots-1:0] !== records[index].desc[DataSlots*5-1:0])
        $fatal(1, "tb_sec: record %0d descriptors changed", index);
      for (int s = 0; s < DataSlots; s++) begin
        if (plain_body.slots[s] !== data_slot(records[index].plain, s))
          $fatal(1, "tb_sec: record %0d plaintext slot %0d", index, s);
      end
      if (plain_body.slots[DataSlots] !== '0)
        $fatal(1, "tb_sec: record %0d delivered with tag slot %h", index, plain_body.slots[DataSlots]);
      latency = cycle - sent_cycle[rx_next_ext];
      if (latency > rx_latency_max) rx_latency_max = latency;
      if (latency < rx_latency_min) rx_latency_min = latency;
      rx_next_ext = rx_next_ext + 1;
      rx_checked++;
      if (rx_checked % 200 == 0) $display("tb_sec: cycle %0d %0d receive flits checked", cycle, rx_checked);
    end
  end

  // Every flit that fails at the in-order point is NAKed again
  always @(posedge clk) begin
    if (rst_n && u_reorder.fail) begin
      renak_due[int'(release_seq)] = 1'b1;
      renaks_expected++;
    end
    if (rst_n && nak_valid && renak_due.exists(int'(nak_seq))) begin
      logic [63:0] ext;
      renak_due.delete(int'(nak_seq));
      renaks_seen++;
      ext = rx_next_ext + 64'(SeqBits'(nak_seq - rx_next_ext[SeqBits-1:0]));
      replay_queue.push_back(rx_base_index + int'(ext - rx_base_ext));
    end
  end

  always @(posedge clk) begin
    if (rst_n && tag_error) tag_errors_seen++;
  end

  // Random transmit backpressure from a fixed seed
  always @(negedge clk) begin
    tx_out_ready = ($urandom % 100) < TxReadyPercent;
  end

  task automatic wait_drained();
    int waited;
    waited = 0;
    while (tx_expect.size() != 0 || (rx_last_ext != '1 && rx_next_ext <= rx_last_ext)) begin
      if (replay_queue.size() != 0) begin
        int index;
        index = replay_queue.pop_front();
        $display("tb_sec: cycle %0d record %0d replayed after its NAK", cycle, index);
        send_rx(index, 0, 1);
      end
      @(negedge clk);
      waited++;
      if (waited > 2000) $fatal(1, "tb_sec: %0d transmit flits and receive from %0d never came out",
                                tx_expect.size(), rx_next_ext);
    end
    repeat (10) @(negedge clk);
  endtask

  // Wait for the transmit side and for every receive flit in front of a held-back one
  task automatic wait_held(input logic [63:0] ext);
    int waited;
    waited = 0;
    while (tx_expect.size() != 0 || rx_next_ext != ext) begin
      @(negedge clk);
      waited++;
      if (waited > 2000) $fatal(1, "tb_sec: %0d transmit flits and receive from %0d, before %0d held back, never came out",
                                tx_expect.size(), rx_next_ext, ext);
    end
    repeat (10) @(negedge clk);
    if (int'(u_dut.u_rx.count_q) != int'(u_dut.u_rx.StoreDepth))
      $fatal(1, "tb_sec: %0d streams stored while the release point waits, expected %0d",
             u_dut.u_rx.count_q, u_dut.u_rx.StoreDepth);
    $display("tb_sec: cycle %0d release waits at %0d with %0d streams stored", cycle, ext,
             u_dut.u_rx.count_q);
  endtask

  task automatic expect_status(input logic [31:0] mask, input logic [31:0] value, input string what);
    logic [31:0] status;
    reg_read(AddrStatus, status);
    if ((status & mask) !== value)
      $fatal(1, "tb_sec: %s, STATUS 0x%08h, expected 0x%08h under mask 0x%08h", what, status, value, mask);
    $display("tb_sec: cycle %0d %s, STATUS 0x%08h", cycle, what, status);
  endtask

  initial begin
    logic [31:0] value;
    int order [$];

    if (!$value$plusargs("vectors=%s", vector_dir)) $fatal(1, "tb_sec: +vectors=DIR missing");
    $readmemh({vector_dir, "/records.hex"}, record_words);
    $readmemh({vector_dir, "/keys.hex"}, key_words);
    for (int i = 0; i < NumRecords; i++) begin
      if ($isunknown(record_words[i])) $fatal(1, "tb_sec: record %0d not read", i);
      records[i].slot   = record_words[i][0];
      records[i].ext    = record_words[i][8+:64];
      records[i].desc   = record_words[i][72+:80];
      records[i].plain  = record_words[i][152+:DataBits];
      records[i].cipher = record_words[i][152+DataBits+:DataBits];
      records[i].tag    = record_words[i][152+2*DataBits+:128];
      records[i].tag_mask = record_words[i][152+2*DataBits+128+:128];
    end
    for (int k = 0; k < NumKeySets; k++) begin
      if ($isunknown(key_words[k])) $fatal(1, "tb_sec: key set %0d not read", k);
    end
    $display("tb_sec: %0d records and %0d key sets read from %s", NumRecords, NumKeySets, vector_dir);

    cycle = 0;
    back_to_back = 0;
    discards_seen = 0;
    burst_mismatches = 0;
    stream_defers = 0;
    held_reads = 0;
    stream_span_min = 1000000;
    tx_checked = 0;
    rx_checked = 0;
    tag_errors_seen = 0;
    tag_errors_expected = 0;
    tx_first_cycle = -1;
    tx_latency = -1;
    rx_latency_max = 0;
    rx_latency_min = 1000;
    tag_slots_checked = 0;
    duplicates_seen = 0;
    rx_next_ext = 0;
    rx_base_index = 0;
    rx_base_ext = 0;
    rx_last_ext = '1;
    renaks_seen = 0;
    renaks_expected = 0;
    refusals = 0;
    ack_enable = 1'b0;
    ack_seq_sent = '0;
    link = '0;
    tx_in = '0;
    rx_half = '0;
    reg_req = '0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    link.state = LinkActive;
    link.flit_enable = 1'b1;
    link.data_enable = 1'b1;

    // No data flit before a transmit key
    @(negedge clk);
    tx_in.valid = 1'b1;
    repeat (50) begin
      @(negedge clk);
      if (tx_in_ready) $fatal(1, "tb_sec: transmit ready without a key");
    end
    tx_in.valid = 1'b0;
    $display("tb_sec: transmit held off without keys");

    // Phase 1: slot 0, 1100 flits across the sequence wrap, transmit and receive together. One
    // flit stays back until slot 1 flits are held behind it in phase 2.
    load_key(0, 0);
    load_key(2, 0);
    repeat (40) @(negedge clk);
    fork
      begin
        for (int i = 0; i < FirstSlotOne; i++) send_tx(i);
      end
      begin
        for (int i = 0; i < FirstSlotOne; i++) begin
          if (i != HeldAcross) send_rx(i, 0, (i % 7 == 3) ? 3 : 0);
          if (i == 500) send_rx_null(SeqBits'(501));
          if (i == BehindWrapAfter) send_behind_wrap(BehindWrap);
        end
      end
    join
    wait_held(records[HeldAcross].ext);
    if (tx_latency != 2) $fatal(1, "tb_sec: transmit latency %0d cycles, expected 2", tx_latency);
    $display("tb_sec: phase 1 done, transmit latency %0d cycles, receive latency up to %0d cycles",
             tx_latency, rx_latency_max);
    if (rx_latency_max > InOrderLatency)
      $fatal(1, "tb_sec: in-order receive latency %0d cycles, over %0d", rx_latency_max, InOrderLatency);
    expect_status(32'h3F, 32'h25, "slot 0 keys valid and in use, slot 1 free");

    // Loads of slots in use are refused
    refused_load(0, "transmit slot 0 is selected");
    refused_load(2, "receive slot 0 holds the last flit released");

    // Phase 2: switch to slot 1 with corrupted, lost and reordered receive flits
    load_key(1, 1);
    load_key(3, 1);
    reg_write(AddrCtrl, 32'h1);
    refused_load(0, "transmit slot 0 is not free");
    ack_enable = 1'b1;
    ack_seq_sent = SeqBits'(FirstSlotOne);
    for (int i = FirstSlotOne; i < FirstSlotOne + 20; i++) begin
      order.push_back(i);
      if (i == FirstSlotOne + SentBeforeHeld - 1) order.push_back(HeldAcross);
    end
    order.push_back(-1120);
    for (int i = 1121; i < 1125; i++) order.push_back(i);
    order.push_back(-2125);
    for (int i = 1126; i < 1130; i++) order.push_back(i);
    for (int i = 1132; i < 1136; i++) order.push_back(i);
    order.push_back(1120);
    order.push_back(1125);
    order.push_back(1131);
    order.push_back(1130);
    for (int i = 1136; i < FirstAfterReinit; i++) order.push_back(i);
    fork
      begin
        for (int i = FirstSlotOne; i < FirstAfterReinit; i++) send_tx(i);
      end
      begin
        foreach (order[k]) begin
          if (order[k] <= -2000) send_rx(-order[k] - 1000, 2, 1);
          else if (order[k] < 0) send_rx(-order[k], 1, 1);
          else send_rx(order[k], 0, 1);
        end
      end
    join
    wait_drained();
    $display("tb_sec: phase 2 done, receive latency up to %0d cycles", rx_latency_max);
    expect_status(32'h3F, 32'h1F, "both slots valid, slot 0 free, slot 1 in use");
    refused_load(3, "receive slot 1 holds the last flit released");
    refused_load(1, "transmit slot 1 is selected");
    if (renaks_seen != renaks_expected || renaks_expected != 2)
      $fatal(1, "tb_sec: %0d of %0d failed flits NAKed again, expected 2", renaks_seen, renaks_expected);
    $display("tb_sec: %0d failed flits NAKed again", renaks_seen);
    if (back_to_back < 10 || discards_seen == 0 || burst_mismatches == 0)
      $fatal(1, "tb_sec: %0d back-to-back presentations, %0d discarded behind a failed verdict, %0d key-slot mismatches mid-burst, expected at least 10, 1 and 1",
             back_to_back, discards_seen, burst_mismatches);
    $display("tb_sec: %0d back-to-back presentations, %0d discarded behind a failed verdict, %0d key-slot mismatches mid-burst",
             back_to_back, discards_seen, burst_mismatches);

    // Receive slot 0 is no longer used, so it loads again, and slot 1 stays valid
    load_key(2, 0);
    expect_status(32'h0F, 32'h0F, "receive slot 0 reloaded beside slot 1");

    // Tag error count and interrupt
    if (tag_errors_seen != tag_errors_expected)
      $fatal(1, "tb_sec: %0d tag errors, expected %0d", tag_errors_seen, tag_errors_expected);
    reg_read(AddrTagErrors, value);
    if (value != 32'(tag_errors_expected))
      $fatal(1, "tb_sec: TAG_ERRORS %0d, expected %0d", value, tag_errors_expected);
    reg_read(AddrIrqStatus, value);
    if (value[0] !== 1'b1) $fatal(1, "tb_sec: tag error interrupt status not set");
    if (irq !== 1'b0) $fatal(1, "tb_sec: interrupt raised while disabled");
    reg_write(AddrIrqEnable, 32'h1);
    @(negedge clk);
    if (irq !== 1'b1) $fatal(1, "tb_sec: interrupt not raised");
    reg_write(AddrIrqStatus, 32'h7);
    @(negedge clk);
    if (irq !== 1'b0) $fatal(1, "tb_sec: interrupt not cleared");
    $display("tb_sec: %0d tag errors counted, interrupt checked", tag_errors_expected);

    // Staged salts read back as loaded
    for (int index = 0; index < 4; index++) begin
      reg_read(AddrSlotBase + 14'(index * 'h40) + 14'h20, value);
      if (value !== key_words[slot_key_set[index]][31:0] || value == '0)
        $fatal(1, "tb_sec: SALT of slot index %0d reads 0x%08h, expected non-zero 0x%08h", index,
               value, key_words[slot_key_set[index]][31:0]);
    end

    // Phase 3: re-initialization drops every key and holds data back
    @(negedge clk);
    link.reinit = 1'b1;
    @(negedge clk);
    link.reinit = 1'b0;
    ack_enable = 1'b0;
    ack_seq_sent = '0;
    expect_status(32'h0F, 32'h00, "keys invalid after re-initialization");
    for (int index = 0; index < 4; index++) begin
      reg_read(AddrSlotBase + 14'(index * 'h40) + 14'h20, value);
      if (value !== '0)
        $fatal(1, "tb_sec: SALT of slot index %0d reads 0x%08h after re-initialization", index, value);
    end
    $display("tb_sec: staged salts cleared by the re-initialization");
    tx_in = '0;
    tx_in.valid = 1'b1;
    repeat (100) begin
      @(negedge clk);
      if (tx_in_ready) $fatal(1, "tb_sec: transmit ready value_after re-initialization");
    end
    tx_in.valid = 1'b0;
    rx_next_ext = 0;
    rx_base_index = FirstAfterReinit;
    rx_base_ext = 0;
    rx_last_ext = '1;
    sent_cycle.delete();
    send_rx(FirstAfterReinit, 3, 2);
    wait_drained();
    $display("tb_sec: data held off and received flit dropped without keys");
    tx_first_cycle = -1;
    tx_latency = -1;
    load_key(0, 2);

    // Null flits under key slot 0 keep arriving; they must not hold off the receive load
    fork
      load_key(2, 2);
      repeat (40) send_rx_null(SeqBits'(0));
    join
    reg_write(AddrCtrl, 32'h0);
    fork
      begin
        for (int i = FirstAfterReinit; i < FirstSameSlot; i++) send_tx(i);
      end
      begin
        for (int i = FirstAfterReinit; i < FirstSameSlot; i++) send_rx(i, 0, 0);
      end
    join
    wait_drained();
    if (tag_errors_seen != tag_errors_expected)
      $fatal(1, "tb_sec: %0d tag errors, expected %0d", tag_errors_seen, tag_errors_expected);

    // Phase 4: re-initialization with streams under slot 0 looked ahead, and slot 0 again after it
    if (!(u_dut.u_rx.count_q != '0 && u_dut.u_rx.slot_q[u_dut.u_rx.head_q] == 1'b0))
      $fatal(1, "tb_sec: no receive stream under slot 0 looked ahead before the re-initialization");
    if (!(u_dut.u_tx.fifo_valid_q[0] && u_dut.u_tx.fifo_q[0].req.slot == 1'b0))
      $fatal(1, "tb_sec: no transmit stream under slot 0 looked ahead before the re-initialization");
    @(negedge clk);
    link.reinit = 1'b1;
    @(negedge clk);
    link.reinit = 1'b0;
    expect_status(32'h0F, 32'h00, "keys invalid after the second re-initialization");
    rx_next_ext = 0;
    rx_base_index = FirstSameSlot;
    rx_base_ext = 0;
    rx_last_ext = '1;
    sent_cycle.delete();
    load_key(0, 3);
    load_key(2, 3);
    fork
      begin
        for (int i = FirstSameSlot; i < NumRecords; i++) send_tx(i);
      end
      begin
        for (int i = FirstSameSlot; i < NumRecords; i++) send_rx(i, 0, 0);
      end
    join
    wait_drained();
    if (tag_errors_seen != tag_errors_expected)
      $fatal(1, "tb_sec: %0d tag errors, expected %0d", tag_errors_seen, tag_errors_expected);
    $display("tb_sec: phase 4 done, slot 0 used again after the re-initialization");

    if (arrivals.size() != 0) $fatal(1, "tb_sec: %0d flits never reached the reorder unit", arrivals.size());
    if (tag_slots_checked < rx_checked)
      $fatal(1, "tb_sec: %0d tag slots checked for %0d flits delivered", tag_slots_checked, rx_checked);
    $display("tb_sec: %0d transmit and %0d receive flits checked, %0d tag errors, %0d tag slots checked",
             tx_checked, rx_checked, tag_errors_seen, tag_slots_checked);
    $display("tb_sec: receive latency %0d to %0d cycles, first half to in-order output, %0d refused loads",
             rx_latency_min, rx_latency_max, refusals);
    if (refusals != 5) $fatal(1, "tb_sec: %0d refused loads, expected 5", refusals);
    $display("tb_sec: fastest eight receive keystreams in %0d cycles", stream_span_min);
    if (stream_span_min > 14)
      $fatal(1, "tb_sec: eight receive keystreams took at least %0d cycles, expected 14", stream_span_min);
    $display("tb_sec: %0d receive streams deferred behind a bank read, %0d offers from the stream register",
             stream_defers, held_reads);
    if (stream_defers == 0 || held_reads == 0)
      $fatal(1, "tb_sec: no receive stream deferred or no offer served from the stream register");
    $display("PASS tb_sec");
    $finish;
  end

endmodule
