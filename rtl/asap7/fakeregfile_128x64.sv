module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] mem[128];

  // an unknown enable or address corrupts the rows it may have written, as the macro would
  always_ff @(posedge wclk) begin
    if (wen_in !== 1'b0 && $isunknown(waddr_in)) begin
      for (int row = 0; row < 128; row++) begin
        mem[row] <= 'x;
      end
    end else if (wen_in === 1'bx) begin
      mem[waddr_in] <= 'x;
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // a read in the cycle of a write to the same row returns the old row
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
