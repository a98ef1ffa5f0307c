// One-port RAM wrapper

module lmg_ram_1p #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                clk,
    input  logic                req,
    input  logic                we,
    input  logic [AddrBits-1:0] addr,
    input  logic [   Width-1:0] wdata,
    output logic [   Width-1:0] rdata
);

  // Read data rule, the same on every mapping
  // A read (req high, we low) gives the word at addr in the next cycle, and only in that cycle.
  // After any other clock edge, a write or an idle one, rdata is undefined, and a write returns
  // no data. The fakeram7 macros give no more, because their Liberty arc drives rd_out after
  // every edge, and the platform model returns X after an idle edge and the old word after a
  // write. The behavioural array holds its word, but no unit may count on it. A unit that needs
  // the word longer keeps it in a register.

`ifdef LMG_ASAP7_MACROS
  // The ASAP7 flow refuses arrays over 4,096 bits, so larger ones go onto fakeram macros
  localparam int unsigned FlopMaxBits = 4096;
  localparam bit UseMacros = (Depth * Width) > FlopMaxBits;
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (UseMacros) begin : g_macros
`ifdef LMG_ASAP7_MACROS
    lmg_ram_macro #(
        .Depth(Depth),
        .Width(Width)
    ) u_macros (
        .clk  (clk),
        .req  (req),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
`endif
  end else begin : g_array
    // Behavioural array
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (req && we) begin
        mem[addr] <= wdata;
      end
    end

    // The flops hold the word, but simulation drives X after every edge that is not a read,
    // so that a unit relying on more than the macros give fails here too
    always_ff @(posedge clk) begin
      if (req && !we) begin
        rdata <= mem[addr];
      end
`ifndef SYNTHESIS
      else begin
        rdata <= 'x;
      end
`endif
    end
  end

`ifndef SYNTHESIS
  // Address in range
  assert property (@(posedge clk) req |-> (32'(addr) < Depth))
  else $error("lmg_ram_1p: address %0d out of range", addr);
`endif

endmodule
