// ASAP7 fakeram_256x128 model

module fakeram_256x128 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [127:0] wd_in,
    output logic [127:0] rd_out
);

  localparam int unsigned Depth = 256;
  localparam int unsigned Width = 128;

  logic [Width-1:0] mem[Depth];

  // Write or read one word
  // The output goes to X after a write or an idle cycle, because the views do not say that it holds.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
