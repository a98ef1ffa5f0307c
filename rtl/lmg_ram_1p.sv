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
  input  logic [Width-1:0]    wdata,
  output logic [Width-1:0]    rdata
);

  // Behavioural array; the physical flow maps this wrapper onto the platform macros
  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk) begin
    if (req && we) begin
      mem[addr] <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (req && !we) begin
      rdata <= mem[addr];
    end
  end

`ifndef SYNTHESIS
  // Address in range
  assert property (@(posedge clk) req |-> (32'(addr) < Depth))
  else $error("lmg_ram_1p: address %0d out of range", addr);
`endif

endmodule
