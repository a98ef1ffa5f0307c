// Reduction engine unit testbench

module tb_red_engine;
  import lmg_pkg::*;

  localparam lmg_cfg_t Cfg = LmgCfgDefault;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned RandomFirst = 8;
  localparam int unsigned RandomContexts = 48;
  localparam int unsigned RateFirst = 64;
  localparam int unsigned RateContexts = 16;
  localparam int unsigned RateSlots = 8;
  localparam int unsigned RateWarmup = 400;
  localparam int unsigned RateWindow = 4000;

  // Register offsets
  localparam logic [13:0] RegCtrl = 14'h000;
  localparam logic [13:0] RegPortMask = 14'h004;
  localparam logic [13:0] RegInject = 14'h008;
  localparam logic [13:0] RegDiscards = 14'h010;
  localparam logic [13:0] RegChecksums = 14'h014;
  localparam logic [13:0] RegResidues = 14'h018;
  localparam logic [13:0] RegPoisoned = 14'h01C;
  localparam logic [13:0] RegResults = 14'h020;
  localparam logic [13:0] RegIrqStatus = 14'h024;
  localparam logic [13:0] RegIrqEnable = 14'h028;
  localparam logic [13:0] RegCntClear = 14'h02C;

  import "DPI-C" function int unsigned red_ref_word(input int fmt, input int op,
                                                    input int unsigned a, input int unsigned b);

  logic                                          clk;
  logic                                          rst_n;
  lmg_granule_t [NumPorts-1:0][SlotsPerHalf-1:0] granules;
  logic         [NumPorts-1:0]                   engine_mode;
  logic         [NumPorts-1:0]                   result_valid;
  lmg_red_msg_t                                  result;
  logic         [NumPorts-1:0]                   result_ready;
  lmg_reg_req_t                                  reg_req;
  lmg_reg_rsp_t                                  reg_rsp;
  logic                                          irq;
  logic         [NumPorts-1:0]                   discard;

  lmg_red_engine #(
    .Cfg(Cfg)
  ) u_dut (
    .clk         (clk),
    .rst_n       (rst_n),
    .granules    (granules),
    .engine_mode (engine_mode),
    .result_valid(result_valid),
    .result      (result),
    .result_ready(result_ready),
    .reg_req     (reg_req),
    .reg_rsp     (reg_rsp),
    .irq         (irq),
    .discard     (discard)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Cycle counter and watchdog
  longint unsigned cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "tb_red_engine: watchdog after %0d cycles", cycle);
  end

  // Reference model state
  typedef logic [GranuleBits-1:0] granule_t;
  typedef granule_t message_t[$];

  int unsigned ctx_fmt   [MaxContexts];
  int unsigned ctx_op    [MaxContexts];
  int unsigned ctx_ranks [MaxContexts];
  int unsigned ctx_port  [MaxContexts][MaxRanks];
  int unsigned ctx_slots [MaxContexts][NumPorts];
  int          ctx_credit[MaxContexts][NumPorts];
  int unsigned ctx_sent  [MaxContexts][NumPorts];
  int unsigned ctx_chunks[MaxContexts];
  int unsigned ctx_next_result[MaxContexts];
  bit          ctx_member[MaxContexts][NumPorts];
  int unsigned port_base [NumPorts];

  typedef logic [MaxRanks-1:0][BlockBits-1:0] ranks_t;
  ranks_t               rank_block[int];
  logic [BlockBits-1:0] expect_block[int];
  bit                   expect_poison[int];
  bit                   bad_checksum[int];

  message_t    port_queue[NumPorts][$];
  int unsigned expect_discards[NumPorts];
  int unsigned seen_discards[NumPorts];
  int unsigned results_seen;
  int unsigned poisoned_seen;
  logic [NumPorts-1:0] port_mask;
  bit          rate_mode;
  bit          random_ready;
  int unsigned starved_flits;

  function automatic int key(input int unsigned c, input int unsigned k);
    return int'(c * 65536 + k);
  endfunction

  // Random element values, mostly in a narrow exponent band
  function automatic logic [31:0] random_fp32();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 10) return $urandom();
    if (pick < 14) return {1'($urandom_range(1)), 8'd0, 23'($urandom())};
    if (pick < 17) begin
      case ($urandom_range(4))
        0: return 32'h0000_0000;
        1: return 32'h8000_0000;
        2: return 32'h7F80_0000;
        3: return 32'hFF80_0000;
        default: return 32'h7F80_0001 | 32'($urandom_range(1) << 22);
      endcase
    end
    return {1'($urandom_range(1)), 8'($urandom_range(140, 118)), 23'($urandom())};
  endfunction

  function automatic logic [15:0] random_bf16();
    logic [31:0] wide;
    wide = random_fp32();
    return wide[31:16];
  endfunction

  function automatic logic [BlockBits-1:0] random_block(input int unsigned fmt);
    logic [BlockBits-1:0] block;
    for (int w = 0; w < BlockWords; w++) begin
      if (fmt == 0) block[32*w+:32] = random_fp32();
      else if (fmt == 1) block[32*w+:32] = {random_bf16(), random_bf16()};
      else block[32*w+:32] = $urandom();
    end
    return block;
  endfunction

  function automatic logic [31:0] block_checksum(input logic [BlockBits-1:0] block);
    logic [31:0] sum;
    sum = '0;
    for (int w = 0; w < BlockWords; w++) sum = sum + block[32*w+:32];
    return sum;
  endfunction

  // Make the operands and expected result of one chunk, in rank order
  function automatic void make_chunk(input int unsigned c, input int unsigned k);
    logic [BlockBits-1:0] acc;
    int id;
    ranks_t blocks;
    id = key(c, k);
    if (expect_block.exists(id)) return;
    for (int r = 0; r < MaxRanks; r++) blocks[r] = random_block(ctx_fmt[c]);
    rank_block[id] = blocks;
    acc = blocks[0];
    for (int r = 1; r < int'(ctx_ranks[c]); r++) begin
      for (int w = 0; w < BlockWords; w++) begin
        acc[32*w+:32] = red_ref_word(int'(ctx_fmt[c]), int'(ctx_op[c]), acc[32*w+:32],
                                     blocks[r][32*w+:32]);
      end
    end
    expect_block[id] = acc;
    if (!expect_poison.exists(id)) expect_poison[id] = 1'b0;
  endfunction

  function automatic message_t build_message(input int unsigned c, input int unsigned k,
                                             input int unsigned r, input int unsigned fmt,
                                             input int unsigned op, input bit result_bit,
                                             input bit corrupt);
    message_t msg;
    lmg_red_header_t header;
    logic [BlockBits-1:0] block;
    ranks_t blocks;
    make_chunk(c, k);
    blocks = rank_block[key(c, k)];
    block = blocks[r];
    header = '0;
    header.checksum = block_checksum(block) ^ (corrupt ? 32'h0000_0100 : 32'h0);
    header.context_id = 8'(c);
    header.chunk = 16'(k);
    header.rank = 2'(r);
    header.fmt = lmg_fmt_e'(fmt);
    header.op = lmg_op_e'(op);
    header.result = result_bit;
    msg.push_back(granule_t'(header));
    for (int g = 0; g < 8; g++) msg.push_back(block[GranuleBits*g+:GranuleBits]);
    return msg;
  endfunction

  // Queue one contribution of rank r for the next chunk of context c
  task automatic send_chunk(input int unsigned c, input int unsigned r, input bit corrupt = 0);
    int unsigned p;
    int unsigned k;
    p = ctx_port[c][r];
    k = ctx_sent[c][p];
    if (corrupt) begin
      bad_checksum[key(c, k)] = 1'b1;
      expect_poison[key(c, k)] = 1'b1;
    end
    port_queue[p].push_back(build_message(c, k, r, ctx_fmt[c], ctx_op[c], 1'b0, corrupt));
    ctx_sent[c][p]++;
    ctx_credit[c][p]--;
    if (ctx_credit[c][p] < 0) $fatal(1, "tb_red_engine: context %0d port %0d over credit", c, p);
  endtask

  // Queue a message that the engine must discard
  task automatic send_discard(input int unsigned p, input message_t msg);
    port_queue[p].push_back(msg);
    expect_discards[p]++;
  endtask

  // Granule drivers
  for (genvar p = 0; p < NumPorts; p++) begin : g_drive
    message_t current;
    int unsigned position;
    bit          flit_second;

    initial begin
      position = 0;
      flit_second = 0;
      current = {};
    end

    always @(negedge clk) begin
      for (int i = 0; i < SlotsPerHalf; i++) granules[p][i] <= '0;
      if (rst_n) begin
        if (rate_mode) begin
          // One message per flit, seven granules then two
          if (!flit_second) begin
            if (current.size() == 0 && port_queue[p].size() != 0) begin
              current = port_queue[p].pop_front();
              position = 0;
            end else if (current.size() == 0) begin
              starved_flits++;
            end
          end
          for (int i = 0; i < SlotsPerHalf; i++) begin
            if (position < current.size() && (flit_second ? i < 2 : 1)) begin
              granules[p][i] <= '{valid: 1'b1, som: position == 0,
                                  eom: position == current.size() - 1,
                                  vc: VcReduction, data: current[position]};
              position++;
            end
          end
          if (position >= current.size()) current = {};
          flit_second = !flit_second;
        end else begin
          // Granules in random slots
          for (int i = 0; i < SlotsPerHalf; i++) begin
            if (current.size() == 0 && port_queue[p].size() != 0) begin
              current = port_queue[p].pop_front();
              position = 0;
            end
            if (current.size() != 0 && $urandom_range(9) < 7) begin
              granules[p][i] <= '{valid: 1'b1, som: position == 0,
                                  eom: position == current.size() - 1,
                                  vc: VcReduction, data: current[position]};
              position++;
              if (position >= current.size()) current = {};
            end
          end
        end
      end
    end
  end

  // Result backpressure
  always @(negedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      result_ready[p] <= random_ready ? ($urandom_range(9) < 6) : 1'b1;
    end
  end

  // Result checker
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (discard[p]) seen_discards[p]++;
        if (result_valid[p] && !result_ready[p]) begin
          $fatal(1, "tb_red_engine: result pushed to port %0d without room", p);
        end
      end
      if (result_valid != '0) begin
        check_result();
      end
    end
  end

  task automatic check_result();
    lmg_red_header_t header;
    int unsigned c;
    int unsigned k;
    int id;
    header = result.header;
    c = header.context_id;
    k = header.chunk;
    id = key(c, k);
    if (result_valid != port_mask) begin
      $fatal(1, "tb_red_engine: result to ports %b, mask %b", result_valid, port_mask);
    end
    if (!header.result || header.rank != 0 || header.reserved != '0) begin
      $fatal(1, "tb_red_engine: bad result header %h", header);
    end
    if (k != (ctx_next_result[c] & 16'hFFFF)) begin
      $fatal(1, "tb_red_engine: context %0d result chunk %0d, expected %0d", c, k,
             ctx_next_result[c]);
    end
    if (!expect_block.exists(id)) $fatal(1, "tb_red_engine: unexpected result %0d/%0d", c, k);
    if (header.fmt != lmg_fmt_e'(ctx_fmt[c]) || header.op != lmg_op_e'(ctx_op[c])) begin
      $fatal(1, "tb_red_engine: context %0d result format or operation wrong", c);
    end
    if (header.poison != expect_poison[id]) begin
      $fatal(1, "tb_red_engine: context %0d chunk %0d poison %0b, expected %0b", c, k,
             header.poison, expect_poison[id]);
    end
    if (!header.poison && result.block != expect_block[id]) begin
      for (int w = 0; w < BlockWords; w++) begin
        if (result.block[32*w+:32] != expect_block[id][32*w+:32]) begin
          $display("tb_red_engine: word %0d got %h expected %h (ranks %h %h %h %h)", w,
                   result.block[32*w+:32], expect_block[id][32*w+:32],
                   rank_block[id][0][32*w+:32], rank_block[id][1][32*w+:32],
                   rank_block[id][2][32*w+:32], rank_block[id][3][32*w+:32]);
        end
      end
      $fatal(1, "tb_red_engine: context %0d chunk %0d fmt %0d op %0d ranks %0d result wrong",
             c, k, ctx_fmt[c], ctx_op[c], ctx_ranks[c]);
    end
    if (header.checksum != block_checksum(result.block)) begin
      $fatal(1, "tb_red_engine: context %0d chunk %0d result checksum wrong", c, k);
    end
    ctx_next_result[c]++;
    results_seen++;
    if (header.poison) poisoned_seen++;
    for (int p = 0; p < NumPorts; p++) begin
      if (ctx_member[c][p]) ctx_credit[c][p]++;
    end
    expect_block.delete(id);
    rank_block.delete(id);
  endtask

  // Register access
  task automatic reg_write(input logic [13:0] addr, input logic [31:0] data);
    @(negedge clk);
    reg_req <= '{valid: 1'b1, write: 1'b1, addr: addr, wdata: data, strb: 4'hF};
    @(negedge clk);
    reg_req <= '0;
    while (!reg_rsp.valid) @(negedge clk);
    if (reg_rsp.error) $fatal(1, "tb_red_engine: write to %h failed", addr);
  endtask

  task automatic reg_read(input logic [13:0] addr, output logic [31:0] data,
                          input bit expect_error = 0);
    @(negedge clk);
    reg_req <= '{valid: 1'b1, write: 1'b0, addr: addr, wdata: '0, strb: 4'h0};
    @(negedge clk);
    reg_req <= '0;
    while (!reg_rsp.valid) @(negedge clk);
    if (reg_rsp.error != expect_error) begin
      $fatal(1, "tb_red_engine: read of %h error %0b", addr, reg_rsp.error);
    end
    data = reg_rsp.rdata;
  endtask

  task automatic check_counter(input logic [13:0] addr, input int unsigned expected,
                               input string name);
    logic [31:0] value;
    reg_read(addr, value);
    if (value != expected) begin
      $fatal(1, "tb_red_engine: %s counter %0d, expected %0d", name, value, expected);
    end
    $display("tb_red_engine: [%0d] %s = %0d", cycle, name, value);
  endtask

  // Context setup over the register window
  task automatic configure(input int unsigned c, input int unsigned fmt, input int unsigned op,
                           input int unsigned ranks, input int unsigned ports[MaxRanks],
                           input int unsigned slots);
    logic [31:0] cfg;
    logic [31:0] value;
    ctx_fmt[c] = fmt;
    ctx_op[c] = op;
    ctx_ranks[c] = ranks;
    ctx_next_result[c] = 0;
    cfg = 32'(fmt << 1) | 32'(op << 3) | 32'(ranks << 5);
    for (int p = 0; p < NumPorts; p++) begin
      ctx_member[c][p] = 0;
      ctx_slots[c][p] = 0;
      ctx_credit[c][p] = 0;
      ctx_sent[c][p] = 0;
    end
    for (int r = 0; r < MaxRanks; r++) begin
      ctx_port[c][r] = ports[r];
      cfg |= 32'(ports[r] << (8 + 2 * r));
      if (r < int'(ranks)) begin
        ctx_member[c][ports[r]] = 1;
        ctx_slots[c][ports[r]] = slots;
        ctx_credit[c][ports[r]] = int'(slots);
      end
    end
    reg_write(14'h2000 + 14'(32 * c), cfg);
    for (int p = 0; p < NumPorts; p++) begin
      if (ctx_member[c][p]) begin
        if (port_base[p] + slots > Cfg.StagingSlots) $fatal(1, "tb_red_engine: slots exhausted");
        reg_write(14'h2004 + 14'(32 * c + 4 * p), 32'(port_base[p]) | 32'(slots << 16));
        port_base[p] += slots;
      end
    end
    reg_write(14'h2000 + 14'(32 * c), cfg | 32'd1);
    reg_read(14'h2000 + 14'(32 * c), value);
    if (value != (cfg | 32'd1)) $fatal(1, "tb_red_engine: CTX_CFG %0d reads %h", c, value);
  endtask

  task automatic wait_results(input int unsigned count, input int unsigned limit = 20000);
    longint unsigned start;
    start = cycle;
    while (results_seen < count) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        $fatal(1, "tb_red_engine: %0d of %0d results after %0d cycles", results_seen, count,
               limit);
      end
    end
  endtask

  task automatic wait_queues();
    bit busy;
    do begin
      @(posedge clk);
      busy = 0;
      for (int p = 0; p < NumPorts; p++) if (port_queue[p].size() != 0) busy = 1;
    end while (busy);
    repeat (40) @(posedge clk);
  endtask

  // Random configuration for one context
  task automatic configure_random(input int unsigned c);
    int unsigned ports[MaxRanks];
    int unsigned ranks;
    int unsigned order[NumPorts];
    int unsigned swap;
    int unsigned position;
    for (int p = 0; p < NumPorts; p++) order[p] = p;
    for (int p = NumPorts - 1; p > 0; p--) begin
      position = $urandom_range(p);
      swap = order[p];
      order[p] = order[position];
      order[position] = swap;
    end
    for (int r = 0; r < MaxRanks; r++) ports[r] = order[r];
    ranks = $urandom_range(4, 2);
    configure(c, $urandom_range(2), $urandom_range(2), ranks, ports, $urandom_range(4, 1));
    ctx_chunks[c] = $urandom_range(12, 3);
  endtask

  // Feed every rank of the random contexts within credit, rank 0 often last
  task automatic feed_random(input int unsigned first, input int unsigned count);
    bit pending;
    int unsigned c;
    int unsigned r;
    int unsigned p;
    int unsigned k;
    do begin
      pending = 0;
      for (int i = 0; i < 4; i++) begin
        c = first + $urandom_range(count - 1);
        r = $urandom_range(ctx_ranks[c] - 1);
        p = ctx_port[c][r];
        k = ctx_sent[c][p];
        if (k < ctx_chunks[c] && ctx_credit[c][p] > 0 && port_queue[p].size() < 3) begin
          // Hold rank 0 back until the other ranks have sent the chunk
          if (r == 0 && c % 2 == 0) begin
            bit behind;
            behind = 0;
            for (int q = 1; q < int'(ctx_ranks[c]); q++) begin
              if (ctx_sent[c][ctx_port[c][q]] <= k) behind = 1;
            end
            if (behind) continue;
          end
          send_chunk(c, r);
        end
      end
      for (int j = 0; j < int'(count); j++) begin
        for (int q = 0; q < int'(ctx_ranks[first+j]); q++) begin
          if (ctx_sent[first+j][ctx_port[first+j][q]] < ctx_chunks[first+j]) pending = 1;
        end
      end
      @(posedge clk);
    end while (pending);
  endtask

  // Reference check of every issued INT32 sum beat: its result, summed, must equal the
  // contributor checksums summed. Log the chunks that the directed context issues.
  localparam int unsigned CorruptContext = 5;

  int unsigned ref_checksum_errors;
  int unsigned corrupt_issues[$];
  int unsigned stale_mismatches;

  always @(posedge clk) begin
    if (rst_n && u_dut.alu_req.valid) check_issue(u_dut.alu_req);
  end

  task automatic check_issue(input lmg_alu_req_t req);
    logic [BlockBits-1:0] acc;
    if (req.tag.fmt == FmtInt32 && req.tag.op == OpSum && !req.tag.poison) begin
      acc = req.operand[0];
      for (int r = 1; r < int'(req.tag.ranks); r++) begin
        for (int w = 0; w < BlockWords; w++) begin
          acc[32*w+:32] = red_ref_word(2, 0, acc[32*w+:32], req.operand[r][32*w+:32]);
        end
      end
      if (block_checksum(acc) != req.tag.checksum_sum) ref_checksum_errors++;
    end
    if (req.tag.context_id == ContextBits'(CorruptContext)) begin
      corrupt_issues.push_back(32'(req.tag.chunk));
    end
  endtask

  // Probe the verdict for a checksum mismatch in a beat that a rewind has made stale
  always @(posedge clk) begin
    if (rst_n && u_dut.u_out.check_valid_q && !u_dut.u_out.current &&
        u_dut.u_out.checksum_error) begin
      stale_mismatches++;
    end
  end

  // Flip one element bit of a staged operand of port 2, as a soft error in the staging RAM
  task automatic corrupt_staged(input int unsigned slot);
    int unsigned row;
    row = slot / 2;
    @(negedge clk);
    if (slot % 2 == 0) begin
      u_dut.u_ctx.g_port[2].u_stage_ram.g_bank[0].u_ram.g_array.mem[row][0] =
        !u_dut.u_ctx.g_port[2].u_stage_ram.g_bank[0].u_ram.g_array.mem[row][0];
    end else begin
      u_dut.u_ctx.g_port[2].u_stage_ram.g_bank[1].u_ram.g_array.mem[row][0] =
        !u_dut.u_ctx.g_port[2].u_stage_ram.g_bank[1].u_ram.g_array.mem[row][0];
    end
  endtask

  // Test sequence
  int unsigned total_results;
  int unsigned total_discards;
  int unsigned residues_before;
  logic [31:0] value;

  initial begin
    int unsigned ports[MaxRanks];
    message_t msg;
    cycle = 0;
    rst_n = 1'b0;
    reg_req = '0;
    engine_mode = '0;
    rate_mode = 0;
    random_ready = 0;
    starved_flits = 0;
    results_seen = 0;
    poisoned_seen = 0;
    ref_checksum_errors = 0;
    stale_mismatches = 0;
    total_results = 0;
    port_mask = '1;
    for (int p = 0; p < NumPorts; p++) begin
      port_base[p] = 0;
      expect_discards[p] = 0;
      seen_discards[p] = 0;
    end
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    engine_mode = '1;
    repeat (3) @(posedge clk);

    // Window defaults and enable
    reg_read(RegPortMask, value);
    if (value != 32'hF) $fatal(1, "tb_red_engine: PORT_MASK resets to %h", value);
    reg_read(14'h0030, value, 1);
    reg_read(14'h2018, value, 1);
    reg_write(RegIrqEnable, 32'h1F);
    reg_write(RegCtrl, 32'h1);

    // Directed sum, rank 0 last
    $display("tb_red_engine: [%0d] directed FP32 sum, rank 0 last", cycle);
    ports = '{2, 0, 3, 1};
    configure(0, 0, 0, 4, ports, 4);
    for (int k = 0; k < 4; k++) begin
      for (int r = 3; r >= 0; r--) send_chunk(0, r);
    end
    total_results += 4;
    wait_results(total_results);

    // Discards
    $display("tb_red_engine: [%0d] discards", cycle);
    ports = '{1, 3, 0, 2};
    configure(1, 1, 2, 2, ports, 2);
    msg = build_message(1, 0, 0, 1, 2, 0, 0);
    void'(msg.pop_back());
    send_discard(1, msg);
    send_discard(1, build_message(1, 0, 0, 1, 2, 1, 0));
    send_discard(1, build_message(1, 0, 0, 3, 2, 0, 0));
    send_discard(1, build_message(1, 0, 0, 1, 3, 0, 0));
    send_discard(1, build_message(2, 0, 0, 1, 2, 0, 0));
    send_discard(0, build_message(1, 0, 0, 1, 2, 0, 0));
    send_discard(3, build_message(1, 0, 2, 1, 2, 0, 0));
    send_discard(1, build_message(1, 1, 0, 1, 2, 0, 0));
    send_discard(1, build_message(1, 0, 0, 0, 2, 0, 0));
    send_discard(1, build_message(1, 0, 0, 1, 0, 0, 0));
    msg = build_message(1, 0, 0, 1, 2, 0, 0);
    msg.push_back(msg[1]);
    send_discard(1, msg);
    wait_queues();
    send_chunk(1, 0);
    send_chunk(1, 0);
    wait_queues();
    ctx_credit[1][1]++;
    send_discard(1, build_message(1, 2, 0, 1, 2, 0, 0));
    ctx_credit[1][1]--;
    wait_queues();
    send_chunk(1, 1);
    send_chunk(1, 1);
    total_results += 2;
    wait_results(total_results);
    send_chunk(1, 0);
    send_chunk(1, 1);
    total_results += 1;
    wait_results(total_results);
    for (int p = 0; p < NumPorts; p++) begin
      if (seen_discards[p] != expect_discards[p]) begin
        $fatal(1, "tb_red_engine: port %0d discards %0d, expected %0d", p, seen_discards[p],
               expect_discards[p]);
      end
    end
    total_discards = 0;
    for (int p = 0; p < NumPorts; p++) total_discards += expect_discards[p];
    check_counter(RegDiscards, total_discards, "DISCARDS");
    reg_read(RegIrqStatus, value);
    if (value[0] != 1'b1 || !irq) $fatal(1, "tb_red_engine: discard interrupt missing");

    // Bad contributor checksum poisons the chunk
    $display("tb_red_engine: [%0d] bad checksum", cycle);
    ports = '{3, 2, 1, 0};
    configure(3, 2, 0, 3, ports, 2);
    send_chunk(3, 0);
    send_chunk(3, 1, 1);
    send_chunk(3, 2);
    send_chunk(3, 2);
    send_chunk(3, 1);
    send_chunk(3, 0);
    total_results += 2;
    wait_results(total_results);
    check_counter(RegChecksums, 1, "CHECKSUMS");
    check_counter(RegPoisoned, 1, "POISONED");

    // One injected residue error re-executes the chunk
    $display("tb_red_engine: [%0d] injected residue error", cycle);
    ports = '{0, 1, 2, 3};
    configure(4, 0, 0, 4, ports, 2);
    reg_write(RegInject, 32'h8000_0105);
    for (int r = 0; r < 4; r++) send_chunk(4, r);
    total_results += 1;
    wait_results(total_results);
    check_counter(RegResidues, 1, "RESIDUES");
    check_counter(RegPoisoned, 1, "POISONED");

    // Two injected errors on one chunk poison it
    $display("tb_red_engine: [%0d] chunk failing twice", cycle);
    expect_poison[key(4, 1)] = 1'b1;
    reg_write(RegInject, 32'h8000_0203);
    for (int r = 0; r < 4; r++) send_chunk(4, r);
    do reg_read(RegInject, value); while (value[31]);
    reg_write(RegInject, 32'h8000_0010);
    total_results += 1;
    wait_results(total_results);
    check_counter(RegResidues, 3, "RESIDUES");
    check_counter(RegPoisoned, 2, "POISONED");
    reg_read(14'h2000 + 14'(32 * 4) + 14'h14, value);
    if (value != 32'd2) $fatal(1, "tb_red_engine: CTX_STATUS reads %0d, expected 2", value);

    // Result checksum mismatch in a beat that a rewind has made stale. Rank 1 of chunks 0 and 1
    // is staged first and chunk 1 is corrupted in the RAM. With rank 0 sent back to back, chunk
    // 1 issues behind chunk 0, whose injected residue error rewinds it. Chunk 1 then fails stale,
    // fails again and is sent poisoned, and every one of those beats counts in RESIDUES.
    $display("tb_red_engine: [%0d] checksum mismatch in a stale beat", cycle);
    ports = '{1, 2, 0, 3};
    begin
      int unsigned base;
      int unsigned expected_issues[$];
      int unsigned residues_case;
      int unsigned mismatches_case;
      base = port_base[2];
      configure(CorruptContext, 2, 0, 2, ports, 2);
      send_chunk(CorruptContext, 1);
      send_chunk(CorruptContext, 1);
      wait_queues();
      corrupt_staged(base + 1);
      expect_poison[key(CorruptContext, 1)] = 1'b1;
      reg_read(RegResidues, value);
      residues_case = value;
      mismatches_case = ref_checksum_errors;
      corrupt_issues.delete();
      stale_mismatches = 0;
      reg_write(RegInject, 32'h8000_0004);
      send_chunk(CorruptContext, 0);
      send_chunk(CorruptContext, 0);
      total_results += 2;
      wait_results(total_results);
      repeat (40) @(posedge clk);
      mismatches_case = ref_checksum_errors - mismatches_case;
      $display("tb_red_engine: issues of the context %p, %0d stale mismatches, %0d beats failing the reference checksum",
               corrupt_issues, stale_mismatches, mismatches_case);
      expected_issues = '{0, 1, 0, 1, 1};
      if (corrupt_issues != expected_issues) begin
        $fatal(1, "tb_red_engine: chunk 1 did not issue behind the rewound chunk 0");
      end
      if (stale_mismatches != 1) begin
        $fatal(1, "tb_red_engine: %0d stale beats with a checksum mismatch, expected 1",
               stale_mismatches);
      end
      if (mismatches_case != 3) begin
        $fatal(1, "tb_red_engine: %0d beats fail the reference checksum, expected 3",
               mismatches_case);
      end
      check_counter(RegResidues, residues_case + 1 + mismatches_case, "RESIDUES");
      check_counter(RegChecksums, 1, "CHECKSUMS");
      check_counter(RegPoisoned, 3, "POISONED");

      // Disable the context and give its slots back to the later cases
      reg_write(14'h2000 + 14'(32 * CorruptContext), 32'h0);
      port_base[1] -= 2;
      port_base[2] -= 2;
    end

    // Random contexts, multicast to three ports, backpressure, injections
    $display("tb_red_engine: [%0d] random traffic on %0d contexts", cycle, RandomContexts);
    reg_write(RegPortMask, 32'hB);
    port_mask = 4'hB;
    random_ready = 1;
    for (int c = RandomFirst; c < RandomFirst + RandomContexts; c++) configure_random(c);
    for (int c = RandomFirst; c < RandomFirst + RandomContexts; c++) begin
      total_results += ctx_chunks[c];
    end
    reg_read(RegResidues, value);
    residues_before = value;
    fork
      feed_random(RandomFirst, RandomContexts);
      begin
        for (int i = 0; i < 6; i++) begin
          repeat (400) @(posedge clk);
          reg_write(RegInject, 32'h8000_0000 | 32'($urandom_range(2) << 8) |
                                32'($urandom_range(63)));
        end
      end
    join
    wait_results(total_results, 100000);
    reg_read(RegResidues, value);
    $display("tb_red_engine: %0d results, %0d residue errors injected and recovered",
             results_seen, value - residues_before);
    if (value == residues_before) $fatal(1, "tb_red_engine: no injection took effect");
    check_counter(RegPoisoned, 3, "POISONED");
    random_ready = 0;
    reg_write(RegPortMask, 32'hF);
    port_mask = 4'hF;

    // Sustained rate, one BF16 contribution per flit on each port
    $display("tb_red_engine: [%0d] sustained rate", cycle);
    for (int c = RateFirst; c < RateFirst + RateContexts; c++) begin
      int unsigned rotate;
      rotate = c % NumPorts;
      ports = '{rotate, (rotate + 1) % 4, (rotate + 2) % 4, (rotate + 3) % 4};
      configure(c, 1, 0, 4, ports, RateSlots);
      ctx_chunks[c] = 1 << 30;
    end
    wait_queues();
    rate_mode = 1;
    fork
      begin : rate_feed
        int unsigned next[NumPorts];
        for (int p = 0; p < NumPorts; p++) next[p] = p;
        forever begin
          for (int p = 0; p < NumPorts; p++) begin
            int unsigned c;
            int unsigned r;
            c = RateFirst + next[p];
            for (r = 0; r < MaxRanks; r++) if (ctx_port[c][r] == p) break;
            if (port_queue[p].size() < 2 && ctx_credit[c][p] > 0) begin
              send_chunk(c, r);
              next[p] = (next[p] + 1) % RateContexts;
            end
          end
          @(posedge clk);
        end
      end
      begin
        int unsigned results_start;
        int unsigned starved_start;
        real rate;
        repeat (RateWarmup) @(posedge clk);
        results_start = results_seen;
        starved_start = starved_flits;
        repeat (RateWindow / 2) @(posedge clk);
        reg_write(RegInject, 32'h8000_0107);
        repeat (RateWindow / 2) @(posedge clk);
        rate = real'(results_seen - results_start) / real'(RateWindow);
        $display("tb_red_engine: sustained %0.3f chunks per cycle over %0d cycles (target 0.5)",
                 rate, RateWindow);
        $display("tb_red_engine: %0d contribution flits without credit (target 0)",
                 starved_flits - starved_start);
        if (rate < 0.49) $fatal(1, "tb_red_engine: rate %0.3f below target", rate);
        if (starved_flits != starved_start) $fatal(1, "tb_red_engine: VC 2 backpressured");
        disable rate_feed;
      end
    join
    rate_mode = 0;
    wait_queues();
    // Complete the chunks that the stop left without every rank
    for (int c = RateFirst; c < RateFirst + RateContexts; c++) begin
      int unsigned most;
      most = 0;
      for (int r = 0; r < MaxRanks; r++) begin
        if (ctx_sent[c][ctx_port[c][r]] > most) most = ctx_sent[c][ctx_port[c][r]];
      end
      for (int r = 0; r < MaxRanks; r++) begin
        while (ctx_sent[c][ctx_port[c][r]] < most) send_chunk(c, r);
      end
    end
    wait_queues();
    begin
      int unsigned outstanding;
      outstanding = 0;
      for (int c = RateFirst; c < RateFirst + RateContexts; c++) begin
        outstanding += ctx_sent[c][ctx_port[c][0]] - ctx_next_result[c];
      end
      total_results = results_seen + outstanding;
    end
    wait_results(total_results);

    // Final counters
    check_counter(RegResults, results_seen, "RESULTS");
    check_counter(RegPoisoned, poisoned_seen, "POISONED");
    check_counter(RegDiscards, total_discards, "DISCARDS");
    reg_write(RegCntClear, 32'h1);
    check_counter(RegResults, 0, "RESULTS after clear");
    reg_write(RegIrqStatus, 32'h1F);
    reg_read(RegIrqStatus, value);
    if (value != 0) $fatal(1, "tb_red_engine: IRQ_STATUS %h after clear", value);
    $display("tb_red_engine: %0d results checked in %0d cycles", results_seen, cycle);
    $display("PASS tb_red_engine");
    $finish;
  end

endmodule
