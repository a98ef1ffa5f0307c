// Tile register block unit testbench

module tb_regs;
  import lmg_pkg::*;

  // The security build decodes every window
  localparam lmg_cfg_t Cfg = LmgCfgSec;
  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned RandomAccesses = 400;

  // Global block
  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrBuild = 16'h0004;
  localparam logic [15:0] AddrIrqSummary = 16'h0008;
  localparam logic [15:0] AddrScratch = 16'h000C;

  // Port block offsets
  localparam logic [9:0] PortCtrl = 10'h000;
  localparam logic [9:0] PortVcWeight = 10'h004;
  localparam logic [9:0] PortReplay = 10'h008;
  localparam logic [9:0] PortHeartbeat = 10'h00C;
  localparam logic [9:0] PortErrorWindow = 10'h010;
  localparam logic [9:0] PortLockLoss = 10'h014;
  localparam logic [9:0] PortTraining = 10'h018;
  localparam logic [9:0] PortStatus = 10'h020;
  localparam logic [9:0] PortSeq = 10'h024;
  localparam logic [9:0] PortIrqStatus = 10'h030;
  localparam logic [9:0] PortIrqEnable = 10'h034;
  localparam logic [9:0] PortCounterClear = 10'h038;
  localparam logic [9:0] PortCounterBase = 10'h040;

  localparam logic [15:0] RedBase = 16'h4000;
  localparam logic [15:0] SecBase = 16'h8000;
  localparam int unsigned NumRw = 8;
  localparam logic [31:0] EventMask = 32'((64'd1 << NumPortEvents) - 1);

  logic                                     clk;
  logic                                     rst_n;
  logic                                     pclk;
  logic                                     presetn;
  lmg_apb_req_t                             apb_req;
  lmg_apb_rsp_t                             apb_rsp;
  logic                                     core_req;
  logic                                     core_write;
  logic             [ApbAddrBits-1:0]       core_addr;
  logic             [ApbDataBits-1:0]       core_wdata;
  logic             [3:0]                   core_strb;
  logic                                     core_done;
  logic                                     core_error;
  logic             [ApbDataBits-1:0]       core_rdata;
  lmg_port_ctrl_t   [NumPorts-1:0]          port_ctrl;
  lmg_port_status_t [NumPorts-1:0]          port_status;
  lmg_port_event_t  [NumPorts-1:0]          port_events;
  lmg_reg_req_t                             red_reg_req;
  lmg_reg_rsp_t                             red_reg_rsp;
  logic                                     red_irq;
  lmg_reg_req_t     [NumPorts-1:0]          sec_reg_req;
  lmg_reg_rsp_t     [NumPorts-1:0]          sec_reg_rsp;
  logic             [NumPorts-1:0]          sec_irq;
  logic                                     irq;

  lmg_apb_bridge u_bridge (
    .pclk      (pclk),
    .presetn   (presetn),
    .apb_req   (apb_req),
    .apb_rsp   (apb_rsp),
    .clk       (clk),
    .rst_n     (rst_n),
    .core_req  (core_req),
    .core_write(core_write),
    .core_addr (core_addr),
    .core_wdata(core_wdata),
    .core_strb (core_strb),
    .core_done (core_done),
    .core_error(core_error),
    .core_rdata(core_rdata)
  );

  lmg_regs #(
    .Cfg(Cfg)
  ) u_dut (
    .clk        (clk),
    .rst_n      (rst_n),
    .core_req   (core_req),
    .core_write (core_write),
    .core_addr  (core_addr),
    .core_wdata (core_wdata),
    .core_strb  (core_strb),
    .core_done  (core_done),
    .core_error (core_error),
    .core_rdata (core_rdata),
    .port_ctrl  (port_ctrl),
    .port_status(port_status),
    .port_events(port_events),
    .red_reg_req(red_reg_req),
    .red_reg_rsp(red_reg_rsp),
    .red_irq    (red_irq),
    .sec_reg_req(sec_reg_req),
    .sec_reg_rsp(sec_reg_rsp),
    .sec_irq    (sec_irq),
    .irq        (irq)
  );

  // Core clock period 4, APB clock period 6
  initial clk = 1'b0;
  always #2 clk = ~clk;
  initial pclk = 1'b0;
  always #3 pclk = ~pclk;

  // Cycle counter and watchdog
  longint unsigned cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "tb_regs: watchdog expired at cycle %0d", cycle);
  end

  // Window models answer after a random delay
  typedef struct {
    bit          write;
    logic [13:0] addr;
    logic [31:0] wdata;
  } window_access_t;

  window_access_t red_seen[$];
  window_access_t sec_seen[NumPorts][$];
  int unsigned    red_delay;
  int unsigned    sec_delay[NumPorts];
  logic [13:0]    red_addr_q;
  logic [13:0]    sec_addr_q[NumPorts];

  function automatic logic [31:0] red_answer(logic [13:0] addr);
    return 32'hA500_0000 | 32'(addr);
  endfunction

  function automatic logic [31:0] sec_answer(int port, logic [13:0] addr);
    return 32'h5EC0_0000 | (32'(port) << 16) | 32'(addr);
  endfunction

  // Offsets with bits 11:10 both set answer with an error
  function automatic bit window_error(logic [13:0] addr);
    return addr[11:10] == 2'b11;
  endfunction

  always @(posedge clk) begin
    red_reg_rsp <= '0;
    if (red_reg_req.valid) begin
      if (red_delay != 0) $fatal(1, "tb_regs: reduction request while one is open");
      red_seen.push_back('{red_reg_req.write, red_reg_req.addr, red_reg_req.wdata});
      red_addr_q <= red_reg_req.addr;
      red_delay  <= 1 + $urandom_range(0, 3);
    end else if (red_delay == 1) begin
      red_reg_rsp.valid <= 1'b1;
      red_reg_rsp.error <= window_error(red_addr_q);
      red_reg_rsp.rdata <= red_answer(red_addr_q);
      red_delay         <= 0;
    end else if (red_delay != 0) begin
      red_delay <= red_delay - 1;
    end
    for (int p = 0; p < NumPorts; p++) begin
      sec_reg_rsp[p] <= '0;
      if (sec_reg_req[p].valid) begin
        if (sec_delay[p] != 0) $fatal(1, "tb_regs: security request while one is open");
        sec_seen[p].push_back('{sec_reg_req[p].write, sec_reg_req[p].addr, sec_reg_req[p].wdata});
        sec_addr_q[p] <= sec_reg_req[p].addr;
        sec_delay[p]  <= 1 + $urandom_range(0, 3);
      end else if (sec_delay[p] == 1) begin
        sec_reg_rsp[p].valid <= 1'b1;
        sec_reg_rsp[p].error <= window_error(sec_addr_q[p]);
        sec_reg_rsp[p].rdata <= sec_answer(p, sec_addr_q[p]);
        sec_delay[p]         <= 0;
      end else if (sec_delay[p] != 0) begin
        sec_delay[p] <= sec_delay[p] - 1;
      end
    end
  end

  // Event pulses, counted by the model, and events forced into the cycle of a core write
  bit                        events_on;
  int unsigned               event_percent;
  longint unsigned           event_count[NumPorts][NumPortEvents];
  logic [NumPortEvents-1:0]  event_seen[NumPorts];
  bit                        collide_on;
  int unsigned               collide_port;
  logic [NumPortEvents-1:0]  collide_bits;
  bit                        collide_hit;
  int unsigned               retrain_pulses[NumPorts];

  always @(negedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      logic [NumPortEvents-1:0] bits;
      bits = '0;
      if (events_on) begin
        for (int e = 0; e < NumPortEvents; e++) begin
          bits[e] = ($urandom_range(0, 99) < event_percent);
        end
      end
      if (collide_on && p == collide_port && core_req && core_write &&
          core_addr[15:12] == 4'h1 && core_addr[11:10] == 2'(p)) begin
        bits        = bits | collide_bits;
        collide_hit = 1'b1;
      end
      port_events[p] = lmg_port_event_t'(bits);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int e = 0; e < NumPortEvents; e++) begin
          if (port_events[p][e]) event_count[p][e]++;
        end
        event_seen[p] = event_seen[p] | NumPortEvents'(port_events[p]);
        if (port_ctrl[p].retrain) retrain_pulses[p]++;
      end
    end
  end

  // APB transfers on pclk
  int unsigned transfers;

  task automatic apb_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata,
                            output bit error);
    @(posedge pclk);
    apb_req.psel    <= 1'b1;
    apb_req.penable <= 1'b0;
    apb_req.pwrite  <= write;
    apb_req.paddr   <= addr;
    apb_req.pwdata  <= wdata;
    apb_req.pstrb   <= write ? strb : 4'h0;
    apb_req.pprot   <= 3'b000;
    @(posedge pclk);
    apb_req.penable <= 1'b1;
    do @(posedge pclk); while (!apb_rsp.pready);
    rdata = apb_rsp.prdata;
    error = apb_rsp.pslverr;
    apb_req.psel    <= 1'b0;
    apb_req.penable <= 1'b0;
    transfers++;
  endtask

  task automatic write_reg(input logic [15:0] addr, input logic [31:0] wdata,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit error;
    apb_access(1'b1, addr, wdata, strb, rdata, error);
    if (error) $fatal(1, "tb_regs: write %h to %h answered PSLVERR", wdata, addr);
  endtask

  task automatic read_reg(input logic [15:0] addr, output logic [31:0] rdata);
    bit error;
    apb_access(1'b0, addr, '0, 4'h0, rdata, error);
    if (error) $fatal(1, "tb_regs: read of %h answered PSLVERR", addr);
  endtask

  task automatic expect_reg(input logic [15:0] addr, input logic [31:0] expected,
                            input string what);
    logic [31:0] rdata;
    read_reg(addr, rdata);
    if (rdata !== expected) begin
      $fatal(1, "tb_regs: %s at %h reads %h, expected %h", what, addr, rdata, expected);
    end
  endtask

  task automatic expect_error(input bit write, input logic [15:0] addr, input string what);
    logic [31:0] rdata;
    bit error;
    apb_access(write, addr, 32'hFFFF_FFFF, 4'hF, rdata, error);
    if (!error) $fatal(1, "tb_regs: %s at %h completed without PSLVERR", what, addr);
  endtask

  function automatic logic [15:0] port_addr(int port, logic [9:0] offset);
    return 16'h1000 + 16'(port) * 16'h400 + 16'(offset);
  endfunction

  // Model of the read-write port registers: offset, writable bits, reset value
  logic [9:0]  rw_offset[NumRw] = '{PortCtrl, PortVcWeight, PortReplay, PortHeartbeat,
                                    PortErrorWindow, PortLockLoss, PortIrqEnable, PortTraining};
  logic [31:0] rw_mask[NumRw] = '{32'h0000_0007, 32'h0000_FFFF, 32'h00FF_FFFF, 32'h000F_FFFF,
                                  32'hFFFF_001F, 32'h0000_00FF, EventMask, 32'h000F_FFFF};
  logic [31:0] rw_reset[NumRw] = '{32'h0000_0001, 32'h0000_1111, 32'h0008_0100, 32'h0000_1000,
                                   32'h0040_000C, 32'h0000_0010, 32'h0000_0000,
                                   32'h0001_0000};
  logic [31:0] rw_value[NumPorts][NumRw];
  logic [31:0] scratch_value;

  // Port control outputs must follow the register model
  task automatic check_port_ctrl(int port);
    lmg_port_ctrl_t c;
    c = port_ctrl[port];
    if ({c.engine_mode, c.fec_flag_only, c.enable} !== rw_value[port][0][2:0] ||
        c.vc_weight !== rw_value[port][1][15:0] ||
        c.replay_period !== rw_value[port][2][15:0] ||
        c.replay_limit !== rw_value[port][2][23:16] ||
        c.heartbeat_period !== rw_value[port][3][19:0] ||
        c.error_window_log2 !== rw_value[port][4][4:0] ||
        c.error_threshold !== rw_value[port][4][31:16] ||
        c.lock_loss_run !== rw_value[port][5][7:0] ||
        c.training_timeout !== rw_value[port][7][19:0]) begin
      $fatal(1, "tb_regs: port %0d control outputs %h differ from the written registers", port,
             c);
    end
  endtask

  function automatic logic [31:0] status_word(lmg_port_status_t s);
    logic [31:0] w;
    w = '0;
    w[2:0] = 3'(s.link_state);
    w[3] = s.lane_reversed;
    w[4] = s.training_failed;
    w[5] = s.peer_engine_mode;
    w[6] = s.peer_sec;
    for (int l = 0; l < NumLanes; l++) w[16+4*l+:4] = s.lane_skew[l];
    return w;
  endfunction

  // Core reset pulse, with the APB side left running
  task automatic core_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (6) @(posedge pclk);
    scratch_value = '0;
    for (int p = 0; p < NumPorts; p++) begin
      for (int r = 0; r < NumRw; r++) rw_value[p][r] = rw_reset[r];
      for (int e = 0; e < NumPortEvents; e++) event_count[p][e] = 0;
      event_seen[p] = '0;
    end
  endtask

  // Stimulus and checks
  initial begin
    logic [31:0] rdata;
    logic [31:0] expected;
    logic [31:0] wdata;
    logic [3:0]  strb;
    bit          error;
    int unsigned pulses;

    apb_req       = '0;
    port_status   = '0;
    port_events   = '0;
    red_irq       = 1'b0;
    sec_irq       = '0;
    events_on     = 1'b0;
    collide_on    = 1'b0;
    event_percent = 0;
    rst_n         = 1'b0;
    presetn       = 1'b0;
    repeat (4) @(posedge clk);
    presetn = 1'b1;
    core_reset();

    // Reset values
    $display("tb_regs: reset values");
    expect_reg(AddrId, 32'h4C4D_474C, "ID");
    expect_reg(AddrBuild, 32'h0000_0003, "BUILD");
    expect_reg(AddrScratch, 32'h0, "SCRATCH");
    for (int p = 0; p < NumPorts; p++) begin
      for (int r = 0; r < NumRw; r++) begin
        expect_reg(port_addr(p, rw_offset[r]), rw_reset[r], "reset value");
      end
      check_port_ctrl(p);
    end

    // Scratch with byte strobes
    $display("tb_regs: scratch with byte strobes");
    for (int i = 0; i < 24; i++) begin
      wdata = $urandom();
      strb  = 4'($urandom_range(0, 15));
      write_reg(AddrScratch, wdata, strb);
      for (int b = 0; b < 4; b++) begin
        if (strb[b]) scratch_value[8*b+:8] = wdata[8*b+:8];
      end
      expect_reg(AddrScratch, scratch_value, "SCRATCH");
    end

    // Random writes and reads of the port registers
    $display("tb_regs: port registers");
    for (int i = 0; i < RandomAccesses; i++) begin
      int unsigned p;
      int unsigned r;
      p     = $urandom_range(0, NumPorts - 1);
      r     = $urandom_range(0, NumRw - 1);
      wdata = $urandom();
      if ($urandom_range(0, 3) == 0) begin
        // Write 1 to the retrain bit
        r = 0;
        wdata[3] = 1'b1;
      end
      pulses = retrain_pulses[p];
      write_reg(port_addr(p, rw_offset[r]), wdata);
      rw_value[p][r] = wdata & rw_mask[r];
      if (retrain_pulses[p] != pulses + ((r == 0 && wdata[3]) ? 1 : 0)) begin
        $fatal(1, "tb_regs: port %0d retrain pulsed %0d times for a write of %h to offset %h", p,
               retrain_pulses[p] - pulses, wdata, rw_offset[r]);
      end
      check_port_ctrl(p);
      read_reg(port_addr(p, rw_offset[r]), rdata);
      if (rdata !== rw_value[p][r]) begin
        $fatal(1, "tb_regs: port %0d offset %h reads %h, expected %h", p, rw_offset[r], rdata,
               rw_value[p][r]);
      end
    end

    // A write to PORT_CTRL without byte 0 changes nothing
    $display("tb_regs: PORT_CTRL byte strobes");
    for (int p = 0; p < NumPorts; p++) begin
      pulses = retrain_pulses[p];
      write_reg(port_addr(p, PortCtrl), ~rw_value[p][0] | 32'h8, 4'b1110);
      if (retrain_pulses[p] != pulses) $fatal(1, "tb_regs: retrain without byte 0 strobe");
      check_port_ctrl(p);
      expect_reg(port_addr(p, PortCtrl), rw_value[p][0], "PORT_CTRL after a masked write");
    end
    for (int p = 0; p < NumPorts; p++) begin
      for (int r = 0; r < NumRw; r++) expect_reg(port_addr(p, rw_offset[r]), rw_value[p][r], "RW");
    end

    // Status and sequence words
    $display("tb_regs: status and sequence");
    for (int i = 0; i < 32; i++) begin
      int unsigned p;
      p = $urandom_range(0, NumPorts - 1);
      port_status[p] = lmg_port_status_t'($bits(lmg_port_status_t)'({$urandom(), $urandom()}));
      port_status[p].link_state = lmg_link_e'($urandom_range(0, 4));
      expect_reg(port_addr(p, PortStatus), status_word(port_status[p]), "STATUS");
      expected = {6'd0, port_status[p].rx_release, 6'd0, port_status[p].tx_ack_point};
      expect_reg(port_addr(p, PortSeq), expected, "SEQ");
    end

    // Event counters and interrupt status
    $display("tb_regs: event counters");
    event_percent = 30;
    events_on = 1'b1;
    repeat (500) @(posedge clk);
    @(negedge clk);
    events_on = 1'b0;
    repeat (2) @(posedge clk);
    for (int p = 0; p < NumPorts; p++) begin
      for (int e = 0; e < NumPortEvents; e++) begin
        expect_reg(port_addr(p, PortCounterBase + 10'(4 * e)), 32'(event_count[p][e]),
                   "event counter");
      end
      expect_reg(port_addr(p, PortIrqStatus), 32'(event_seen[p]), "IRQ_STATUS");
    end

    // Interrupt enables, summary and output
    $display("tb_regs: interrupts");
    for (int p = 0; p < NumPorts; p++) begin
      write_reg(port_addr(p, PortIrqEnable), 32'h0);
      rw_value[p][6] = '0;
    end
    red_irq = 1'b0;
    sec_irq = '0;
    repeat (4) @(posedge clk);
    expect_reg(AddrIrqSummary, 32'h0, "IRQ_SUMMARY with nothing enabled");
    if (irq !== 1'b0) $fatal(1, "tb_regs: irq high with nothing enabled");
    for (int p = 0; p < NumPorts; p++) begin
      int unsigned e;
      e = $urandom_range(0, NumPortEvents - 1);
      write_reg(port_addr(p, PortIrqEnable), 32'(1) << e);
      rw_value[p][6] = 32'(1) << e;
      expected = 32'(event_seen[p][e]) << p;
      for (int q = 0; q < p; q++) begin
        expected |= 32'(|(event_seen[q] & rw_value[q][6][NumPortEvents-1:0])) << q;
      end
      expect_reg(AddrIrqSummary, expected, "IRQ_SUMMARY");
    end
    red_irq = 1'b1;
    expect_reg(AddrIrqSummary, expected | 32'h10, "IRQ_SUMMARY with the engine interrupt");
    red_irq = 1'b0;
    sec_irq = 4'b0100;
    expect_reg(AddrIrqSummary, expected | 32'h20, "IRQ_SUMMARY with a security interrupt");
    if (irq !== 1'b1) $fatal(1, "tb_regs: irq low with a security interrupt");
    sec_irq = '0;

    // Write 1 to clear, with an event in the cycle of the write
    $display("tb_regs: IRQ_STATUS write 1 to clear");
    for (int p = 0; p < NumPorts; p++) begin
      write_reg(port_addr(p, PortIrqStatus), EventMask);
      event_seen[p] = '0;
      expect_reg(port_addr(p, PortIrqStatus), 32'h0, "IRQ_STATUS after clearing");
    end
    for (int p = 0; p < NumPorts; p++) begin
      write_reg(port_addr(p, PortIrqEnable), EventMask);
      rw_value[p][6] = EventMask;
    end
    repeat (4) @(posedge clk);
    if (irq !== 1'b0) $fatal(1, "tb_regs: irq high with every status bit clear");
    for (int p = 0; p < NumPorts; p++) begin
      int unsigned e;
      e = $urandom_range(0, NumPortEvents - 1);
      collide_port = p;
      collide_bits = NumPortEvents'(1) << e;
      collide_hit  = 1'b0;
      collide_on   = 1'b1;
      write_reg(port_addr(p, PortIrqStatus), EventMask);
      collide_on = 1'b0;
      if (!collide_hit) $fatal(1, "tb_regs: no event met the IRQ_STATUS write");
      event_seen[p] = collide_bits;
      expect_reg(port_addr(p, PortIrqStatus), 32'(collide_bits), "IRQ_STATUS after a collision");
      expect_reg(AddrIrqSummary, 32'(1) << p, "IRQ_SUMMARY after a collision");
      if (irq !== 1'b1) $fatal(1, "tb_regs: irq low with a status bit set and enabled");
      write_reg(port_addr(p, PortIrqStatus), EventMask);
      event_seen[p] = '0;
    end

    // Counter clear, with an event in the cycle of the write
    $display("tb_regs: COUNTER_CLEAR");
    for (int p = 0; p < NumPorts; p++) begin
      int unsigned e;
      e = $urandom_range(0, NumPortEvents - 1);
      collide_port = p;
      collide_bits = NumPortEvents'(1) << e;
      collide_hit  = 1'b0;
      collide_on   = 1'b1;
      write_reg(port_addr(p, PortCounterClear), 32'h1);
      collide_on = 1'b0;
      if (!collide_hit) $fatal(1, "tb_regs: no event met the COUNTER_CLEAR write");
      for (int f = 0; f < NumPortEvents; f++) begin
        event_count[p][f] = 0;
        expect_reg(port_addr(p, PortCounterBase + 10'(4 * f)), 32'h0, "counter after clear");
      end
      expect_reg(port_addr(p, PortCounterClear), 32'h0, "COUNTER_CLEAR");
    end

    // Reduction and security windows
    $display("tb_regs: unit windows");
    for (int i = 0; i < 200; i++) begin
      int unsigned   kind;
      int unsigned   p;
      logic [13:0]   offset;
      logic [15:0]   addr;
      bit            write;
      window_access_t seen;
      kind   = $urandom_range(0, 1);
      p      = $urandom_range(0, NumPorts - 1);
      write  = $urandom_range(0, 1) == 1;
      wdata  = $urandom();
      if (kind == 0) begin
        offset = 14'($urandom()) & ~14'h3;
        addr   = RedBase + 16'(offset);
      end else begin
        offset = 14'($urandom_range(0, 12'hFFF)) & ~14'h3;
        addr   = SecBase + 16'(p) * 16'h1000 + 16'(offset);
      end
      apb_access(write, addr, wdata, 4'hF, rdata, error);
      if (kind == 0) begin
        if (red_seen.size() != 1) $fatal(1, "tb_regs: %0d reduction requests", red_seen.size());
        seen = red_seen.pop_front();
        expected = red_answer(offset);
      end else begin
        for (int q = 0; q < NumPorts; q++) begin
          if (sec_seen[q].size() != (q == p ? 1 : 0)) begin
            $fatal(1, "tb_regs: security port %0d saw %0d requests for an access to port %0d", q,
                   sec_seen[q].size(), p);
          end
        end
        if (red_seen.size() != 0) $fatal(1, "tb_regs: reduction request for a security access");
        seen = sec_seen[p].pop_front();
        expected = sec_answer(p, offset);
      end
      if (seen.write != write || seen.addr !== offset || (write && seen.wdata !== wdata)) begin
        $fatal(1, "tb_regs: access %0d to %h arrived as write %0d offset %h data %h", i, addr,
               seen.write, seen.addr, seen.wdata);
      end
      if (error != window_error(offset)) begin
        $fatal(1, "tb_regs: access to %h PSLVERR %0d, expected %0d", addr, error,
               window_error(offset));
      end
      if (!write && !error && rdata !== expected) begin
        $fatal(1, "tb_regs: read of %h returned %h, expected %h", addr, rdata, expected);
      end
    end

    // Unmapped addresses and read-only registers
    $display("tb_regs: unmapped addresses and read-only registers");
    expect_error(1'b0, 16'h0010, "unused global offset");
    expect_error(1'b1, 16'h0FFC, "unused global offset");
    expect_error(1'b0, port_addr(1, 10'h01C), "unused port offset");
    expect_error(1'b0, port_addr(2, PortCounterBase + 10'(4 * NumPortEvents)),
                 "counter past the last");
    expect_error(1'b0, 16'h2000, "unused block");
    expect_error(1'b1, 16'h3004, "unused block");
    write_reg(AddrId, 32'h0);
    write_reg(port_addr(3, PortStatus), 32'hFFFF_FFFF);
    expect_reg(AddrId, 32'h4C4D_474C, "ID after a write");
    expect_reg(AddrScratch, scratch_value, "SCRATCH after the other accesses");
    for (int p = 0; p < NumPorts; p++) check_port_ctrl(p);

    // APB reset alone, with an access in its first cycle after release
    $display("tb_regs: APB reset alone");
    @(posedge pclk);
    presetn <= 1'b0;
    repeat (3) @(posedge pclk);
    presetn <= 1'b1;
    wdata = $urandom();
    apb_access(1'b1, AddrScratch, wdata, 4'hF, rdata, error);
    if (error) $fatal(1, "tb_regs: first access after an APB reset answered PSLVERR");
    scratch_value = wdata;
    expect_reg(AddrScratch, scratch_value, "SCRATCH after an APB reset");
    for (int p = 0; p < NumPorts; p++) check_port_ctrl(p);

    // Accesses during a core reset fail
    $display("tb_regs: core reset");
    @(negedge clk);
    rst_n = 1'b0;
    expect_error(1'b1, AddrScratch, "write during a core reset");
    expect_error(1'b0, AddrId, "read during a core reset");
    @(negedge clk);
    rst_n = 1'b1;
    repeat (6) @(posedge pclk);
    scratch_value = '0;
    expect_reg(AddrScratch, 32'h0, "SCRATCH after a core reset");

    $display("tb_regs: %0d APB transfers in %0d cycles", transfers, cycle);
    $display("PASS tb_regs");
    $finish;
  end

endmodule
