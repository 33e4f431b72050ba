// Serial vectoring CORDIC
module ngb_cordic #(
    parameter int WIDTH = 22
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_abort,
    input  logic                    i_start,
    input  logic signed [WIDTH-1:0] i_x,
    input  logic signed [WIDTH-1:0] i_y,
    output logic                    o_busy,
    output logic                    o_done,
    output logic signed [WIDTH-1:0] o_magnitude,
    output logic        [     15:0] o_angle
);

  localparam int ITERATIONS = 14;
  localparam int STEP_WIDTH = 4;
  localparam int ANGLE_WIDTH = 16;
  localparam logic [ANGLE_WIDTH-1:0] HALF_TURN = 16'd32768;

  typedef logic [STEP_WIDTH-1:0] step_t;

  // Rotation angles in units of 360/65536 degrees
  function automatic logic [ANGLE_WIDTH-1:0] step_angle(input step_t step);
    case (step)
      4'd0: step_angle = 16'd8192;
      4'd1: step_angle = 16'd4836;
      4'd2: step_angle = 16'd2555;
      4'd3: step_angle = 16'd1297;
      4'd4: step_angle = 16'd651;
      4'd5: step_angle = 16'd326;
      4'd6: step_angle = 16'd163;
      4'd7: step_angle = 16'd81;
      4'd8: step_angle = 16'd41;
      4'd9: step_angle = 16'd20;
      4'd10: step_angle = 16'd10;
      4'd11: step_angle = 16'd5;
      4'd12: step_angle = 16'd3;
      default: step_angle = 16'd1;
    endcase
  endfunction

  logic                          running_r;
  logic                          running_nxt;
  logic                          done_r;
  logic                          done_nxt;
  step_t                         step_r;
  step_t                         step_nxt;
  logic signed [      WIDTH-1:0] x_r;
  logic signed [      WIDTH-1:0] x_nxt;
  logic signed [      WIDTH-1:0] y_r;
  logic signed [      WIDTH-1:0] y_nxt;
  logic        [ANGLE_WIDTH-1:0] z_r;
  logic        [ANGLE_WIDTH-1:0] z_nxt;
  logic signed [      WIDTH-1:0] x_shifted;
  logic signed [      WIDTH-1:0] y_shifted;

  assign x_shifted = x_r >>> step_r;
  assign y_shifted = y_r >>> step_r;

  // Rotate toward the x axis, one iteration per cycle
  always_comb begin
    running_nxt = running_r;
    done_nxt    = 1'b0;
    step_nxt    = step_r;
    x_nxt       = x_r;
    y_nxt       = y_r;
    z_nxt       = z_r;
    if (i_abort) begin
      running_nxt = 1'b0;
    end else if (i_start) begin
      running_nxt = 1'b1;
      step_nxt    = '0;
      if (i_x < 0) begin
        x_nxt = -i_x;
        y_nxt = -i_y;
        z_nxt = HALF_TURN;
      end else begin
        x_nxt = i_x;
        y_nxt = i_y;
        z_nxt = '0;
      end
    end else if (running_r) begin
      if (y_r >= 0) begin
        x_nxt = x_r + y_shifted;
        y_nxt = y_r - x_shifted;
        z_nxt = z_r + step_angle(step_r);
      end else begin
        x_nxt = x_r - y_shifted;
        y_nxt = y_r + x_shifted;
        z_nxt = z_r - step_angle(step_r);
      end
      step_nxt = step_r + 1'b1;
      if (32'(step_r) == ITERATIONS - 1) begin
        running_nxt = 1'b0;
        done_nxt    = 1'b1;
      end
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      done_r    <= 1'b0;
      step_r    <= '0;
    end else begin
      running_r <= running_nxt;
      done_r    <= done_nxt;
      step_r    <= step_nxt;
    end
  end

  // Datapath
  always_ff @(posedge i_clk) begin
    x_r <= x_nxt;
    y_r <= y_nxt;
    z_r <= z_nxt;
  end

  assign o_busy      = running_r;
  assign o_done      = done_r;
  assign o_magnitude = x_r;
  assign o_angle     = z_r;

`ifndef SYNTHESIS
  // Count iterations of each run
  int unsigned iteration_count;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      iteration_count <= 0;
    end else if (running_r) begin
      iteration_count <= iteration_count + 1;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> iteration_count == ITERATIONS)
  else $error("ngb_cordic: done after %0d iterations", iteration_count);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !running_r)
  else $error("ngb_cordic: start while running");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !$isunknown({i_x, i_y}))
  else $error("ngb_cordic: unknown operand at start");

  // Keep the input away from the most negative value, whose negation overflows
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_start |-> i_x != {1'b1, {(WIDTH - 1) {1'b0}}})
  else $error("ngb_cordic: x at the most negative value");
`endif

endmodule
