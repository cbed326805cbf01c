module svl2_fifo #(
    parameter type data_t = logic,
    parameter int unsigned Depth = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic push_i,
    input data_t data_i,
    input logic pop_i,
    output data_t data_o,
    output logic empty_o,
    output logic full_o,
    output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned PtrBits = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountBits = $clog2(Depth + 1);

  data_t storage_q[Depth];
  logic [PtrBits-1:0] rd_ptr_q;
  logic [PtrBits-1:0] wr_ptr_q;
  logic [CountBits-1:0] count_q;

  function automatic logic [PtrBits-1:0] next_ptr(logic [PtrBits-1:0] ptr);
    return (ptr == PtrBits'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign empty_o = (count_q == '0);
  assign full_o  = (count_q == CountBits'(Depth));
  assign count_o = count_q;
  assign data_o  = storage_q[rd_ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop_i) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      case ({
        push_i, pop_i
      })
        2'b10:   count_q <= count_q + 1'b1;
        2'b01:   count_q <= count_q - 1'b1;
        default: count_q <= count_q;
      endcase
    end
  end

  // payload storage needs no reset
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      storage_q[wr_ptr_q] <= data_i;
    end
  end

`ifndef SYNTHESIS
  push_not_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> (!full_o || pop_i));
  pop_not_empty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !empty_o);
`endif

endmodule
