// Fakeram macro array

module lmg_ram_macro #(
    parameter  int unsigned Depth    = 256,
    parameter  int unsigned Width    = 64,
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                clk,
    input  logic                req,
    input  logic                we,
    input  logic [AddrBits-1:0] addr,
    input  logic [   Width-1:0] wdata,
    output logic [   Width-1:0] rdata
);

  // Macro shapes, one port and no write mask
  localparam int unsigned NumShapes = 3;
  localparam int unsigned ShapeBits = 2;
  localparam logic [ShapeBits-1:0] Shape64x256 = 0;
  localparam logic [ShapeBits-1:0] Shape256x256 = 1;
  localparam int unsigned ShapeDepth[NumShapes] = '{64, 256, 2048};
  localparam int unsigned ShapeWidth[NumShapes] = '{256, 256, 39};
  localparam int unsigned ShapeArea[NumShapes] = '{1518, 2752, 3354};

  function automatic int unsigned macro_count(input logic [ShapeBits-1:0] shape);
    int unsigned rows;
    int unsigned columns;
    rows    = (Depth + ShapeDepth[shape] - 1) / ShapeDepth[shape];
    columns = (Width + ShapeWidth[shape] - 1) / ShapeWidth[shape];
    return rows * columns;
  endfunction

  // Pick the fewest macros, then the least macro area
  function automatic logic [ShapeBits-1:0] pick_shape();
    logic [ShapeBits-1:0] best;
    best = '0;
    for (int s = 1; s < NumShapes; s++) begin
      if ((macro_count(
              ShapeBits'(s)
          ) < macro_count(
              best
          )) || ((macro_count(
              ShapeBits'(s)
          ) == macro_count(
              best
          )) && (ShapeArea[s] < ShapeArea[best]))) begin
        best = ShapeBits'(s);
      end
    end
    return best;
  endfunction

  localparam logic [ShapeBits-1:0] Shape = pick_shape();
  localparam int unsigned MacroDepth = ShapeDepth[Shape];
  localparam int unsigned MacroWidth = ShapeWidth[Shape];
  localparam int unsigned MacroAddrBits = $clog2(MacroDepth);
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PaddedWidth = Columns * MacroWidth;

  logic [MacroAddrBits-1:0]                  macro_addr;
  logic [  PaddedWidth-1:0]                  padded_wdata;
  logic [         Rows-1:0]                  row_req;
  /* verilator lint_off UNUSEDSIGNAL */  // pad columns past Width are never read
  logic [         Rows-1:0][PaddedWidth-1:0] row_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  assign macro_addr   = MacroAddrBits'(addr);
  assign padded_wdata = PaddedWidth'(wdata);

  // Decode the row and hold the row of the last read
  if (Rows > 1) begin : g_rows
    localparam int unsigned RowBits = $clog2(Rows);

    logic [RowBits-1:0] row;
    logic [RowBits-1:0] read_row_q;

    assign row = RowBits'(addr >> MacroAddrBits);

    for (genvar r = 0; r < Rows; r++) begin : g_req
      assign row_req[r] = req && (row == RowBits'(r));
    end

    // Select data only, so no reset
    always_ff @(posedge clk) begin
      if (req && !we) begin
        read_row_q <= row;
      end
    end

    assign rdata = row_rdata[read_row_q][Width-1:0];
  end else begin : g_one_row
    assign row_req[0] = req;
    assign rdata      = row_rdata[0][Width-1:0];
  end

  // Macro tiles
  for (genvar r = 0; r < Rows; r++) begin : g_row
    for (genvar c = 0; c < Columns; c++) begin : g_column
      if (Shape == Shape64x256) begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (row_req[r]),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (padded_wdata[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else if (Shape == Shape256x256) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (row_req[r]),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (padded_wdata[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (row_req[r]),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (padded_wdata[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end
    end
  end

`ifndef SYNTHESIS
  // Address in range
  assert property (@(posedge clk) req |-> (32'(addr) < Depth))
  else $error("lmg_ram_macro: address %0d out of range", addr);
`endif

endmodule
