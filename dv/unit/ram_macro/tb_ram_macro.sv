// Fakeram macro array testbench

/* verilator lint_off DECLFILENAME */  // checker module sits beside the top

module ram_macro_check #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64,
    parameter int unsigned Ops = 4000,
    parameter bit Array = 1'b0,
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic clk,
    output logic done
);

  logic                req;
  logic                we;
  logic [AddrBits-1:0] addr;
  logic [   Width-1:0] wdata;
  logic [   Width-1:0] rdata;

  logic [   Width-1:0] model          [Depth];
  logic                written        [Depth];
  logic [   Width-1:0] expected;
  logic                expected_known;
  logic [   Width-1:0] last_word;

  // Macro array, or the behavioural array of the wrapper
  if (Array) begin : g_array
    lmg_ram_1p #(
        .Depth(Depth),
        .Width(Width)
    ) dut (
        .clk  (clk),
        .req  (req),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end else begin : g_macro
    lmg_ram_macro #(
        .Depth(Depth),
        .Width(Width)
    ) dut (
        .clk  (clk),
        .req  (req),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int i = 0; i < Width; i += 32) begin
      word = (word << 32) | Width'($urandom());
    end
    return word;
  endfunction

  initial begin
    int unsigned reads;
    int unsigned unheld;
    done           = 1'b0;
    req            = 1'b0;
    we             = 1'b0;
    addr           = '0;
    wdata          = '0;
    expected       = '0;
    expected_known = 1'b0;
    last_word      = '0;
    reads          = 0;
    unheld         = 0;
    for (int unsigned a = 0; a < Depth; a++) begin
      written[a] = 1'b0;
    end
    @(posedge clk);

    for (int unsigned op = 0; op < Ops; op++) begin
      // Drive a random request
      req   = ($urandom_range(0, 3) != 0);
      we    = ($urandom_range(0, 1) != 0);
      addr  = AddrBits'($urandom_range(0, Depth - 1));
      wdata = random_word();
      @(posedge clk);
      #1;

      // Check the word in the cycle after its read. After any other edge the models drive X,
      // so count the edges at which the last word read did not stay.
      if (req && !we) begin
        expected_known = written[addr];
        expected       = model[addr];
        reads++;
        if (expected_known && (rdata !== expected)) begin
          $fatal(1, "tb_ram_macro: %0dx%0d read mismatch after op %0d", Depth, Width, op);
        end
        last_word = rdata;
      end else if (rdata !== last_word) begin
        unheld++;
      end
      if (req && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end
    end

    // A model that held its output would let a unit rely on more than the wrapper guarantees
    if (unheld == 0) begin
      $fatal(1, "tb_ram_macro: %0dx%0d output held its word after every write and idle edge",
             Depth, Width);
    end

    req = 1'b0;
    $display("tb_ram_macro: %0dx%0d passed %0d operations, %0d reads, %0d other edges unheld",
             Depth, Width, Ops, reads, unheld);
    done = 1'b1;
  end

endmodule
/* verilator lint_on DECLFILENAME */

module tb_ram_macro;

  localparam int unsigned NumCases = 8;

  logic                       clk;
  logic        [NumCases-1:0] done;
  int unsigned                cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Replay and reorder RAM, receive buffer, staging bank, security stream bank, then row-tiled
  // shapes
  ram_macro_check #(
      .Depth(256),
      .Width(1863)
  ) u_replay (
      .clk (clk),
      .done(done[0])
  );
  ram_macro_check #(
      .Depth(128),
      .Width(2080)
  ) u_rx_buffer (
      .clk (clk),
      .done(done[1])
  );
  ram_macro_check #(
      .Depth(128),
      .Width(1057)
  ) u_stage (
      .clk (clk),
      .done(done[2])
  );
  ram_macro_check #(
      .Depth(16),
      .Width(1792)
  ) u_stream (
      .clk (clk),
      .done(done[6])
  );
  ram_macro_check #(
      .Depth(512),
      .Width(100)
  ) u_two_rows (
      .clk (clk),
      .done(done[3])
  );
  ram_macro_check #(
      .Depth(4096),
      .Width(20),
      .Ops  (20000)
  ) u_deep (
      .clk (clk),
      .done(done[4])
  );
  ram_macro_check #(
      .Depth(40),
      .Width(300)
  ) u_shallow (
      .clk (clk),
      .done(done[5])
  );

  // Behavioural array of the wrapper, as every unit testbench uses it
  ram_macro_check #(
      .Depth(64),
      .Width(48),
      .Array(1'b1)
  ) u_array (
      .clk (clk),
      .done(done[7])
  );

  // Watchdog and end of test
  initial begin
    process::self().srandom(1);
    cycles = 0;
    while ((&done) !== 1'b1) begin
      @(posedge clk);
      cycles++;
      if (cycles > 50000) begin
        $fatal(1, "tb_ram_macro: watchdog after %0d cycles", cycles);
      end
    end
    $display("PASS tb_ram_macro");
    $finish;
  end

endmodule
