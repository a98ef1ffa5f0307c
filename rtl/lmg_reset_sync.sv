// Reset synchronizer

module lmg_reset_sync (
  input  logic clk,
  input  logic rst_n,
  output logic rst_n_sync
);

  logic meta;
  logic release_q;

  // Release after two clock edges
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta      <= 1'b0;
      release_q <= 1'b0;
    end else begin
      meta      <= 1'b1;
      release_q <= meta;
    end
  end

  // Gate with the input so that assertion reaches every flop at once, even before the first
  // clock edge after power-up
  assign rst_n_sync = rst_n && release_q;

endmodule
