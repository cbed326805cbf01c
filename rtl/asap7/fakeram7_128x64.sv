module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  logic [63:0] mem[128];

  logic write;

  assign write = ce_in && we_in;

  // an unknown enable or address corrupts the rows it may have written, as the macro would
  always_ff @(posedge clk) begin
    if (write !== 1'b0 && $isunknown(addr_in)) begin
      for (int row = 0; row < 128; row++) begin
        mem[row] <= 'x;
      end
    end else if (write === 1'bx) begin
      mem[addr_in] <= 'x;
    end else if (write) begin
      mem[addr_in] <= wd_in;
    end
  end

  // the output is undefined after a cycle without ce_in, so nothing may rely on it holding
  always_ff @(posedge clk) begin
    if (ce_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
