// Core port FIFO

module srr_core_port_fifo #(
    parameter  int unsigned Depth        = 4,
    parameter  type         T            = logic,
    localparam int unsigned PointerWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth   = $clog2(Depth + 1)
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic flush_i,
    input  logic push_i,
    input  T     data_i,
    input  logic pop_i,
    output T     data_o,
    output logic empty_o,
    output logic full_o
);

  localparam logic [PointerWidth-1:0] LastPointer = PointerWidth'(Depth - 1);

  T                        storage_q       [Depth];
  logic [PointerWidth-1:0] read_pointer_q;
  logic [PointerWidth-1:0] write_pointer_q;
  logic [  CountWidth-1:0] count_q;
  logic                    push;
  logic                    pop;

  assign empty_o = (count_q == '0);
  assign full_o = (count_q == CountWidth'(Depth));
  assign data_o = storage_q[read_pointer_q];

  // Ignore a push into a full queue and a pop from an empty one, which the checkers flag
  assign push = push_i && !full_o && !flush_i;
  assign pop = pop_i && !empty_o && !flush_i;

  // Advance pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pointer_q  <= '0;
      write_pointer_q <= '0;
      count_q         <= '0;
    end else if (flush_i) begin
      read_pointer_q  <= '0;
      write_pointer_q <= '0;
      count_q         <= '0;
    end else if (push || pop) begin
      if (pop) begin
        read_pointer_q <= (read_pointer_q == LastPointer) ? '0 : read_pointer_q + 1'b1;
      end
      if (push) begin
        write_pointer_q <= (write_pointer_q == LastPointer) ? '0 : write_pointer_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Store entries
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_pointer_q] <= data_i;
    end
  end

endmodule
