// Small flop FIFO
module ngb_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    parameter int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_push,
    input  logic [      WIDTH-1:0] i_push_data,
    input  logic                   i_pop,
    output logic [      WIDTH-1:0] o_head,
    output logic [COUNT_WIDTH-1:0] o_count,
    output logic                   o_empty,
    output logic                   o_full
);

  localparam int POINTER_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [        WIDTH-1:0] storage_r       [DEPTH];
  logic [POINTER_WIDTH-1:0] write_pointer_r;
  logic [POINTER_WIDTH-1:0] read_pointer_r;
  logic [  COUNT_WIDTH-1:0] count_r;

  // Advance a pointer with wrap
  function automatic logic [POINTER_WIDTH-1:0] next_pointer(input logic [POINTER_WIDTH-1:0] value);
    if (32'(value) == DEPTH - 1) begin
      return '0;
    end
    return value + 1'b1;
  endfunction

  // Store pushed entries
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      storage_r[write_pointer_r] <= i_push_data;
    end
  end

  // Track pointers and count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_pointer_r <= '0;
      read_pointer_r  <= '0;
      count_r         <= '0;
    end else begin
      if (i_push) begin
        write_pointer_r <= next_pointer(write_pointer_r);
      end
      if (i_pop) begin
        read_pointer_r <= next_pointer(read_pointer_r);
      end
      case ({
        i_push, i_pop
      })
        2'b10:   count_r <= count_r + 1'b1;
        2'b01:   count_r <= count_r - 1'b1;
        default: count_r <= count_r;
      endcase
    end
  end

  assign o_head  = storage_r[read_pointer_r];
  assign o_count = count_r;
  assign o_empty = (count_r == '0);
  assign o_full  = (32'(count_r) == DEPTH);

`ifndef SYNTHESIS
  // Check no overflow, a push into a full FIFO needs a pop in the same cycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_push && o_full) |-> i_pop)
  else $error("ngb_fifo: overflow");

  // Check no underflow
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty)
  else $error("ngb_fifo: underflow");

  // Check count range
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH)
  else $error("ngb_fifo: count out of range");
`endif

endmodule
