// Tile register block unit testbench

module tb_regs;
  import lmg_pkg::*;
  import lmg_sec_pkg::*;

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
  localparam int unsigned WindowAccesses = 1500;

  // Reduction window offsets
  localparam logic [13:0] RedCtrl = 14'h000;
  localparam logic [13:0] RedPortMask = 14'h004;
  localparam logic [13:0] RedInject = 14'h008;
  localparam logic [13:0] RedResults = 14'h020;
  localparam logic [13:0] RedIrqStatus = 14'h024;
  localparam logic [13:0] RedIrqEnable = 14'h028;
  localparam logic [13:0] RedCntClear = 14'h02C;
  localparam logic [13:0] RedCtxBase = 14'h2000;
  localparam int unsigned NumCtx = Cfg.NumContexts;

  // Security window offsets
  localparam logic [13:0] SecCtrl = 14'h000;
  localparam logic [13:0] SecTagErrors = 14'h008;
  localparam logic [13:0] SecIrqStatus = 14'h00C;
  localparam logic [13:0] SecIrqEnable = 14'h010;
  localparam logic [13:0] SecCounterClear = 14'h014;
  localparam logic [13:0] SecSlotBase = 14'h100;
  localparam logic [13:0] SecSaltOffset = 14'h020;
  localparam logic [13:0] SecLoadOffset = 14'h024;

  // Kinds of writable window registers, for the strobe coverage count
  typedef enum int unsigned {
    KindRedControl,
    KindRedContext,
    KindRedSlots,
    KindSecControl,
    KindSecKey,
    KindSecSalt,
    KindSecLoad,
    NumKinds
  } window_kind_e;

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

  // Window answers come from the models or, with real_windows set, from the register files
  bit                                       real_windows;
  lmg_reg_rsp_t                             red_model_rsp;
  lmg_reg_rsp_t     [NumPorts-1:0]          sec_model_rsp;
  lmg_reg_req_t                             red_unit_req;
  lmg_reg_rsp_t                             red_unit_rsp;
  lmg_reg_req_t     [NumPorts-1:0]          sec_unit_req;
  lmg_reg_rsp_t     [NumPorts-1:0]          sec_unit_rsp;

  // Reduction register file signals
  logic                                     red_enable;
  logic [NumPorts-1:0]                      red_port_mask;
  logic                                     inject_armed;
  logic [1:0]                               inject_stage;
  logic [5:0]                               inject_lane;
  logic [NumCtx-1:0]                        ctx_enable;
  lmg_fmt_e [NumCtx-1:0]                    ctx_fmt;
  lmg_op_e [NumCtx-1:0]                     ctx_op;
  logic [NumCtx-1:0][2:0]                   ctx_ranks;
  logic [NumCtx-1:0][MaxRanks-1:0][RankBits-1:0] ctx_port;
  logic [NumCtx-1:0][NumPorts-1:0][7:0]     slot_base;
  logic [NumCtx-1:0][NumPorts-1:0][8:0]     slot_count;
  logic                                     clear_valid;
  logic [ContextBits-1:0]                   clear_context;
  logic                                     red_unit_irq;
  logic                                     red_result_event;

  // Security register file signals
  logic [NumPorts-1:0]                      sec_tag_error;
  logic [NumPorts-1:0]                      sec_tx_slot;
  logic [NumPorts-1:0][NumKeySlots-1:0]     sec_commit;
  logic [NumPorts-1:0][NumKeySlots-1:0][KeyBits-1:0] sec_key;
  logic [NumPorts-1:0][NumKeySlots-1:0][SaltBits-1:0] sec_salt;
  logic [NumPorts-1:0]                      sec_unit_irq;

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

  // Register files of the windows
  always_comb begin
    red_unit_req       = red_reg_req;
    red_unit_req.valid = red_reg_req.valid && real_windows;
    red_reg_rsp        = real_windows ? red_unit_rsp : red_model_rsp;
    for (int p = 0; p < NumPorts; p++) begin
      sec_unit_req[p]       = sec_reg_req[p];
      sec_unit_req[p].valid = sec_reg_req[p].valid && real_windows;
      sec_reg_rsp[p]        = real_windows ? sec_unit_rsp[p] : sec_model_rsp[p];
    end
  end

  lmg_red_regs #(
    .Cfg(Cfg)
  ) u_red_regs (
    .clk           (clk),
    .rst_n         (rst_n),
    .reg_req       (red_unit_req),
    .reg_rsp       (red_unit_rsp),
    .irq           (red_unit_irq),
    .red_enable    (red_enable),
    .port_mask     (red_port_mask),
    .inject_armed  (inject_armed),
    .inject_stage  (inject_stage),
    .inject_lane   (inject_lane),
    .inject_taken  (1'b0),
    .ctx_enable    (ctx_enable),
    .ctx_fmt       (ctx_fmt),
    .ctx_op        (ctx_op),
    .ctx_ranks     (ctx_ranks),
    .ctx_port      (ctx_port),
    .slot_base     (slot_base),
    .slot_count    (slot_count),
    .clear_valid   (clear_valid),
    .clear_context (clear_context),
    .issue_chunk   ('0),
    .discard_count ('0),
    .checksum_count('0),
    .residue_event (1'b0),
    .poisoned_event(1'b0),
    .result_event  (red_result_event)
  );

  for (genvar p = 0; p < NumPorts; p++) begin : g_sec
    lmg_sec_regs u_sec_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .reg_req     (sec_unit_req[p]),
      .reg_rsp     (sec_unit_rsp[p]),
      .reinit      (1'b0),
      .key_valid   ('0),
      .key_pending ('0),
      .key_busy    (1'b0),
      .key_loaded  (1'b0),
      .tx_free     ('0),
      .load_allowed('1),
      .tag_error   (sec_tag_error[p]),
      .tx_slot     (sec_tx_slot[p]),
      .commit      (sec_commit[p]),
      .key         (sec_key[p]),
      .salt        (sec_salt[p]),
      .irq         (sec_unit_irq[p])
    );
  end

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
    red_model_rsp <= '0;
    if (red_reg_req.valid && !real_windows) begin
      if (red_delay != 0) $fatal(1, "tb_regs: reduction request while one is open");
      red_seen.push_back('{red_reg_req.write, red_reg_req.addr, red_reg_req.wdata});
      red_addr_q <= red_reg_req.addr;
      red_delay  <= 1 + $urandom_range(0, 3);
    end else if (red_delay == 1) begin
      red_model_rsp.valid <= 1'b1;
      red_model_rsp.error <= window_error(red_addr_q);
      red_model_rsp.rdata <= red_answer(red_addr_q);
      red_delay         <= 0;
    end else if (red_delay != 0) begin
      red_delay <= red_delay - 1;
    end
    for (int p = 0; p < NumPorts; p++) begin
      sec_model_rsp[p] <= '0;
      if (sec_reg_req[p].valid && !real_windows) begin
        if (sec_delay[p] != 0) $fatal(1, "tb_regs: security request while one is open");
        sec_seen[p].push_back('{sec_reg_req[p].write, sec_reg_req[p].addr, sec_reg_req[p].wdata});
        sec_addr_q[p] <= sec_reg_req[p].addr;
        sec_delay[p]  <= 1 + $urandom_range(0, 3);
      end else if (sec_delay[p] == 1) begin
        sec_model_rsp[p].valid <= 1'b1;
        sec_model_rsp[p].error <= window_error(sec_addr_q[p]);
        sec_model_rsp[p].rdata <= sec_answer(p, sec_addr_q[p]);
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

  // Context clears and key loads seen at the register files
  int unsigned            clear_count;
  logic [ContextBits-1:0] clear_last;
  logic [15:0]            cfg_at_clear;
  logic [15:0]            cfg_after_clear;
  bit                     clear_was_valid;
  int unsigned            commit_count[NumPorts][NumKeySlots];

  function automatic logic [15:0] ctx_cfg_word(int c);
    logic [15:0] w;
    w      = '0;
    w[0]   = ctx_enable[c];
    w[2:1] = 2'(ctx_fmt[c]);
    w[4:3] = 2'(ctx_op[c]);
    w[7:5] = ctx_ranks[c];
    for (int r = 0; r < MaxRanks; r++) w[8+2*r+:2] = ctx_port[c][r];
    return w;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      if (clear_was_valid) cfg_after_clear = ctx_cfg_word(int'(clear_last));
      clear_was_valid = clear_valid;
      if (clear_valid) begin
        clear_count++;
        clear_last   = clear_context;
        cfg_at_clear = ctx_cfg_word(int'(clear_context));
      end
      for (int p = 0; p < NumPorts; p++) begin
        for (int k = 0; k < NumKeySlots; k++) begin
          if (sec_commit[p][k]) commit_count[p][k]++;
        end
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
  int unsigned rw_zero_strobes[NumRw];
  int unsigned rw_partial_strobes[NumRw];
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

  function automatic logic [31:0] byte_mask(logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  // Models of the writable registers of the reduction and security windows
  logic [31:0] red_model[logic [13:0]];
  logic [31:0] sec_model[NumPorts][logic [13:0]];
  int unsigned zero_strobe_writes[NumKinds];
  int unsigned partial_strobe_writes[NumKinds];
  logic [13:0] red_control_offsets[4] = '{RedCtrl, RedPortMask, RedInject, RedIrqEnable};

  function automatic logic [31:0] red_writable(logic [13:0] offset);
    if (offset >= RedCtxBase) begin
      if (offset[4:2] == 3'd0) return 32'h0000_FFFF;
      if (offset[4:2] <= 3'(NumPorts)) return 32'h01FF_00FF;
      return '0;
    end
    case (offset)
      RedCtrl:      return 32'h0000_0001;
      RedPortMask:  return 32'h0000_000F;
      RedInject:    return 32'h8000_033F;
      RedIrqEnable: return 32'h0000_001F;
      default:      return '0;
    endcase
  endfunction

  function automatic logic [31:0] red_value(logic [13:0] offset);
    if (red_model.exists(offset)) return red_model[offset];
    return (offset == RedPortMask) ? 32'h0000_000F : 32'h0;
  endfunction

  function automatic logic [31:0] sec_value(int port, logic [13:0] offset);
    if (sec_model[port].exists(offset)) return sec_model[port][offset];
    return '0;
  endfunction

  function automatic logic [13:0] ctx_offset(int context_index, int word);
    return RedCtxBase + 14'(context_index * 'h20) + 14'(word * 4);
  endfunction

  function automatic logic [13:0] slot_offset(int slot, logic [13:0] offset);
    return SecSlotBase + 14'(slot * 'h40) + offset;
  endfunction

  // Reduction control outputs and one context must follow the model
  task automatic check_red_outputs(int context_index);
    logic [31:0] inject;
    logic [31:0] control;
    logic [31:0] port_mask;
    logic [31:0] config_word;
    logic [31:0] slots;
    inject      = red_value(RedInject);
    control     = red_value(RedCtrl);
    port_mask   = red_value(RedPortMask);
    config_word = red_value(ctx_offset(context_index, 0));
    if (red_enable !== control[0] || red_port_mask !== port_mask[3:0] ||
        inject_armed !== inject[31] || inject_stage !== inject[9:8] ||
        inject_lane !== inject[5:0]) begin
      $fatal(1, "tb_regs: reduction control outputs differ from the written registers");
    end
    if (ctx_cfg_word(context_index) !== config_word[15:0]) begin
      $fatal(1, "tb_regs: context %0d outputs %h, expected %h", context_index,
             ctx_cfg_word(context_index), config_word[15:0]);
    end
    for (int p = 0; p < NumPorts; p++) begin
      slots = red_value(ctx_offset(context_index, p + 1));
      if (slot_base[context_index][p] !== slots[7:0] ||
          slot_count[context_index][p] !== slots[24:16]) begin
        $fatal(1, "tb_regs: context %0d port %0d slots %h %h, expected %h", context_index, p,
               slot_base[context_index][p], slot_count[context_index][p], slots);
      end
    end
  endtask

  // Security outputs of one port must follow the model
  task automatic check_sec_outputs(int port);
    logic [31:0] word;
    word = sec_value(port, SecCtrl);
    if (sec_tx_slot[port] !== word[0]) begin
      $fatal(1, "tb_regs: security port %0d tx_slot differs from CTRL", port);
    end
    for (int k = 0; k < NumKeySlots; k++) begin
      if (sec_salt[port][k] !== sec_value(port, slot_offset(k, SecSaltOffset))) begin
        $fatal(1, "tb_regs: security port %0d slot %0d salt %h, expected %h", port, k,
               sec_salt[port][k], sec_value(port, slot_offset(k, SecSaltOffset)));
      end
      for (int w = 0; w < KeyWords; w++) begin
        word = sec_value(port, slot_offset(k, 14'(4 * w)));
        for (int b = 0; b < 4; b++) begin
          if (sec_key[port][k][8*(4*w+b)+:8] !== word[8*(3-b)+:8]) begin
            $fatal(1, "tb_regs: security port %0d slot %0d key word %0d differs from %h", port,
                   k, w, word);
          end
        end
      end
    end
  endtask

  // Count the strobe patterns that each kind of register has seen
  task automatic count_strobes(window_kind_e kind, logic [3:0] strb);
    if (strb == 4'h0) zero_strobe_writes[kind]++;
    else if (strb != 4'hF) partial_strobe_writes[kind]++;
  endtask

  // Write one reduction register and check it against the model
  task automatic red_write(window_kind_e kind, logic [13:0] offset, logic [31:0] wdata,
                           logic [3:0] strb);
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [31:0] mask;
    int unsigned clears;
    int unsigned context_index;
    bit          expect_clear;
    old_value     = red_value(offset);
    mask          = red_writable(offset) & byte_mask(strb);
    new_value     = (old_value & ~mask) | (wdata & mask);
    context_index = int'(offset[12:5]);
    expect_clear  = kind == KindRedContext && strb[0] && !(wdata[0] && old_value[0]);
    clears        = clear_count;
    count_strobes(kind, strb);
    write_reg(RedBase + 16'(offset), wdata, strb);
    red_model[offset] = new_value;
    if (clear_count != clears + (expect_clear ? 1 : 0)) begin
      $fatal(1, "tb_regs: write of %h with strobes %b to %h gave %0d clears, expected %0d",
             wdata, strb, offset, clear_count - clears, expect_clear);
    end
    if (expect_clear) begin
      if (clear_last != ContextBits'(context_index)) begin
        $fatal(1, "tb_regs: clear of context %0d for a write to context %0d", clear_last,
               context_index);
      end
      if (cfg_at_clear !== old_value[15:0] || cfg_after_clear !== new_value[15:0]) begin
        $fatal(1, "tb_regs: context %0d reads %h in its clear cycle and %h after, expected %h %h",
               context_index, cfg_at_clear, cfg_after_clear, old_value[15:0], new_value[15:0]);
      end
    end
    expect_reg(RedBase + 16'(offset), new_value, "reduction register after a strobed write");
    check_red_outputs(kind == KindRedControl ? 0 : context_index);
  endtask

  // Write one security register and check it against the model
  task automatic sec_write(window_kind_e kind, int port, logic [13:0] offset,
                           logic [31:0] wdata, logic [3:0] strb);
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [31:0] mask;
    logic [15:0] addr;
    int unsigned slot;
    int unsigned loads;
    addr = SecBase + 16'(port) * 16'h1000 + 16'(offset);
    slot = int'(offset[7:6]);
    count_strobes(kind, strb);
    if (kind == KindSecLoad) begin
      loads = commit_count[port][slot];
      write_reg(addr, wdata, strb);
      if (commit_count[port][slot] != loads + ((strb[0] && wdata[0]) ? 1 : 0)) begin
        $fatal(1, "tb_regs: LOAD of port %0d slot %0d with %h strobes %b gave %0d loads", port,
               slot, wdata, strb, commit_count[port][slot] - loads);
      end
      return;
    end
    old_value = sec_value(port, offset);
    case (kind)
      KindSecControl: mask = (offset == SecCtrl) ? 32'h1 : 32'h7;
      default:        mask = 32'hFFFF_FFFF;
    endcase
    mask      = mask & byte_mask(strb);
    new_value = (old_value & ~mask) | (wdata & mask);
    write_reg(addr, wdata, strb);
    sec_model[port][offset] = new_value;
    expect_reg(addr, kind == KindSecKey ? 32'h0 : new_value,
               "security register after a strobed write");
    check_sec_outputs(port);
  endtask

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
    real_windows  = 1'b0;
    red_result_event = 1'b0;
    sec_tag_error = '0;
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
      strb  = (i == 0) ? 4'h0 : 4'($urandom_range(0, 15));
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
      strb = ($urandom_range(0, 1) == 0) ? 4'hF : 4'($urandom_range(0, 15));
      if (i < NumPorts * NumRw) begin
        p    = i / NumRw;
        r    = i % NumRw;
        strb = 4'h0;
      end
      if (strb == 4'h0) rw_zero_strobes[r]++;
      else if (strb != 4'hF) rw_partial_strobes[r]++;
      pulses = retrain_pulses[p];
      write_reg(port_addr(p, rw_offset[r]), wdata, strb);
      rw_value[p][r] = (rw_value[p][r] & ~(rw_mask[r] & byte_mask(strb))) |
                       (wdata & rw_mask[r] & byte_mask(strb));
      if (retrain_pulses[p] != pulses + ((r == 0 && strb[0] && wdata[3]) ? 1 : 0)) begin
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
    for (int r = 0; r < NumRw; r++) begin
      if (rw_zero_strobes[r] == 0 || rw_partial_strobes[r] == 0) begin
        $fatal(1, "tb_regs: port offset %h saw %0d writes without strobes and %0d partial", 
               rw_offset[r], rw_zero_strobes[r], rw_partial_strobes[r]);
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

    // Strobes on the write-1-to-clear and trigger registers of the ports
    $display("tb_regs: IRQ_STATUS and COUNTER_CLEAR byte strobes");
    event_percent = 40;
    events_on = 1'b1;
    repeat (50) @(posedge clk);
    @(negedge clk);
    events_on = 1'b0;
    repeat (2) @(posedge clk);
    for (int p = 0; p < NumPorts; p++) begin
      if (event_seen[p][NumPortEvents-1:16] == '0 || event_seen[p][7:0] == '0) begin
        $fatal(1, "tb_regs: port %0d status %h does not reach bytes 0 and 2", p, event_seen[p]);
      end
      for (int k = 0; k < 3; k++) begin
        strb = (k == 0) ? 4'h0 : (k == 1) ? 4'b1110 : 4'b0011;
        write_reg(port_addr(p, PortIrqStatus), EventMask, strb);
        event_seen[p] = event_seen[p] & ~NumPortEvents'(byte_mask(strb));
        expect_reg(port_addr(p, PortIrqStatus), 32'(event_seen[p]), "IRQ_STATUS after a strobed clear");
      end
      for (int k = 0; k < 2; k++) begin
        write_reg(port_addr(p, PortCounterClear), 32'hFFFF_FFFF, (k == 0) ? 4'h0 : 4'b1110);
        for (int f = 0; f < NumPortEvents; f++) begin
          expect_reg(port_addr(p, PortCounterBase + 10'(4 * f)), 32'(event_count[p][f]),
                     "counter after a COUNTER_CLEAR without byte 0");
        end
      end
      write_reg(port_addr(p, PortIrqStatus), EventMask, 4'b0100);
      event_seen[p] = '0;
      expect_reg(port_addr(p, PortIrqStatus), 32'h0, "IRQ_STATUS after clearing");
      write_reg(port_addr(p, PortCounterClear), 32'h1, 4'b0001);
      for (int f = 0; f < NumPortEvents; f++) event_count[p][f] = 0;
      expect_reg(port_addr(p, PortCounterBase), 32'h0, "counter after COUNTER_CLEAR");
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

    // Register files of the windows, every writable register with random strobes
    $display("tb_regs: reduction and security register files with byte strobes");
    real_windows = 1'b1;
    expect_reg(RedBase + 16'(RedPortMask), 32'h0000_000F, "PORT_MASK reset value");

    // Write every kind of register once without strobes
    foreach (red_control_offsets[k]) begin
      red_write(KindRedControl, red_control_offsets[k], 32'hFFFF_FFFF, 4'h0);
    end
    for (int w = 0; w <= NumPorts; w++) begin
      red_write(w == 0 ? KindRedContext : KindRedSlots, ctx_offset(w, w), $urandom(), 4'h0);
    end
    for (int p = 0; p < NumPorts; p++) begin
      sec_write(KindSecControl, p, SecCtrl, 32'hFFFF_FFFF, 4'h0);
      sec_write(KindSecControl, p, SecIrqEnable, 32'hFFFF_FFFF, 4'h0);
      sec_write(KindSecKey, p, slot_offset(p, 14'(4 * p)), $urandom(), 4'h0);
      sec_write(KindSecSalt, p, slot_offset(p, SecSaltOffset), $urandom(), 4'h0);
      sec_write(KindSecLoad, p, slot_offset(p, SecLoadOffset), 32'h1, 4'h0);
    end
    for (int i = 0; i < WindowAccesses; i++) begin
      window_kind_e kind;
      int unsigned  p;
      logic [13:0]  offset;
      kind  = window_kind_e'($urandom_range(0, NumKinds - 1));
      p     = $urandom_range(0, NumPorts - 1);
      wdata = $urandom();
      strb  = (i % 8 == 0) ? 4'h0 : 4'($urandom_range(0, 15));
      case (kind)
        KindRedControl: offset = red_control_offsets[$urandom_range(0, 3)];
        KindRedContext: offset = ctx_offset($urandom_range(0, NumCtx - 1), 0);
        KindRedSlots: begin
          offset = ctx_offset($urandom_range(0, NumCtx - 1), $urandom_range(1, NumPorts));
        end
        KindSecControl: offset = ($urandom_range(0, 1) == 0) ? SecCtrl : SecIrqEnable;
        KindSecKey:     offset = slot_offset($urandom_range(0, NumKeySlots - 1),
                                             14'(4 * $urandom_range(0, KeyWords - 1)));
        KindSecSalt:    offset = slot_offset($urandom_range(0, NumKeySlots - 1), SecSaltOffset);
        default:        offset = slot_offset($urandom_range(0, NumKeySlots - 1), SecLoadOffset);
      endcase

      // Reuse a few contexts so that enables meet enabled contexts
      if ((kind == KindRedContext || kind == KindRedSlots) && $urandom_range(0, 1) == 0) begin
        offset[12:5] = 8'($urandom_range(0, 3));
      end
      if (kind <= KindRedSlots) red_write(kind, offset, wdata, strb);
      else sec_write(kind, p, offset, wdata, strb);
    end
    for (int k = 0; k < NumKinds; k++) begin
      if (zero_strobe_writes[k] == 0 || partial_strobe_writes[k] == 0) begin
        $fatal(1, "tb_regs: %s saw %0d writes without strobes and %0d partial",
               window_kind_e'(k), zero_strobe_writes[k], partial_strobe_writes[k]);
      end
    end
    $display("tb_regs: %0d context clears", clear_count);

    // Write-1-to-clear and counter clear of the reduction window
    $display("tb_regs: reduction IRQ_STATUS and CNT_CLEAR byte strobes");
    @(negedge clk);
    red_result_event = 1'b1;
    repeat (5) @(negedge clk);
    red_result_event = 1'b0;
    expect_reg(RedBase + 16'(RedResults), 32'd5, "RESULTS");
    wdata = red_value(RedIrqEnable);
    if (red_unit_irq !== wdata[4]) $fatal(1, "tb_regs: reduction irq differs from its enable");
    for (int k = 0; k < 2; k++) begin
      write_reg(RedBase + 16'(RedIrqStatus), 32'h1F, (k == 0) ? 4'h0 : 4'b1110);
      expect_reg(RedBase + 16'(RedIrqStatus), 32'h10, "IRQ_STATUS after a clear without byte 0");
      write_reg(RedBase + 16'(RedCntClear), 32'h1, (k == 0) ? 4'h0 : 4'b1110);
      expect_reg(RedBase + 16'(RedResults), 32'd5, "RESULTS after a clear without byte 0");
    end
    write_reg(RedBase + 16'(RedIrqStatus), 32'h1F, 4'b0001);
    expect_reg(RedBase + 16'(RedIrqStatus), 32'h0, "IRQ_STATUS after clearing");
    write_reg(RedBase + 16'(RedCntClear), 32'h1, 4'b0001);
    expect_reg(RedBase + 16'(RedResults), 32'h0, "RESULTS after CNT_CLEAR");

    // Write-1-to-clear and counter clear of the security windows
    $display("tb_regs: security IRQ_STATUS and COUNTER_CLEAR byte strobes");
    for (int p = 0; p < NumPorts; p++) begin
      logic [15:0] base;
      base = SecBase + 16'(p) * 16'h1000;
      @(negedge clk);
      sec_tag_error[p] = 1'b1;
      repeat (3) @(negedge clk);
      sec_tag_error[p] = 1'b0;
      expect_reg(base + 16'(SecTagErrors), 32'd3, "TAG_ERRORS");
      wdata = sec_value(p, SecIrqEnable);
      if (sec_unit_irq[p] !== wdata[0]) begin
        $fatal(1, "tb_regs: security port %0d irq differs from its enable", p);
      end
      for (int k = 0; k < 2; k++) begin
        write_reg(base + 16'(SecIrqStatus), 32'h7, (k == 0) ? 4'h0 : 4'b1110);
        expect_reg(base + 16'(SecIrqStatus), 32'h1, "IRQ_STATUS after a clear without byte 0");
        write_reg(base + 16'(SecCounterClear), 32'h1, (k == 0) ? 4'h0 : 4'b1110);
        expect_reg(base + 16'(SecTagErrors), 32'd3, "TAG_ERRORS after a clear without byte 0");
      end
      write_reg(base + 16'(SecIrqStatus), 32'h7, 4'b0001);
      expect_reg(base + 16'(SecIrqStatus), 32'h0, "IRQ_STATUS after clearing");
      write_reg(base + 16'(SecCounterClear), 32'h1, 4'b0001);
      expect_reg(base + 16'(SecTagErrors), 32'h0, "TAG_ERRORS after COUNTER_CLEAR");
    end
    real_windows = 1'b0;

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
