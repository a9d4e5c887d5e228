// ============================================================================
// pa_coord_sum.sv : homography plus mesh coordinates of one pixel
// ============================================================================

module pa_coord_sum
  import pa_pkg::*;
(
    input  logic                                 clk,
    input  logic               [           12:0] n,
    input  logic               [      1:0][28:0] hom_q,
    input  logic               [      1:0][11:0] hom_r,
    input  logic               [2*NUM_CH-1:0][19:0] mesh_q,
    input  logic               [2*NUM_CH-1:0][11:0] mesh_r,
    input  logic                                 low_w,
    input  logic               [            1:0] coarse,
    output coord_t             [  NUM_CH-1:0]    coord,
    output logic                                 outside
);

  localparam logic signed [23:0] CoordLow = 24'(COORD_MIN);
  localparam logic signed [23:0] CoordHigh = 24'(COORD_LIMIT);

  typedef logic signed [23:0] coord_sum_t;

  // ==========================================================================
  // Quotient sum and remainder carry
  // ==========================================================================
  // The quotients arrive as plain bits and are sign-extended here.
  // The quotient sum and the remainder carry are registered apart from the
  // carry add and the range check, which do not fit one clock after them.
  coord_sum_t [NUM_CH-1:0][1:0] sum_part;
  logic       [NUM_CH-1:0][1:0] sum_carry;
  logic                         sum_outside;

  always_ff @(posedge clk) begin
    sum_outside <= low_w || (|coarse);
    for (int c = 0; c < NUM_CH; c++) begin
      for (int axis = 0; axis < 2; axis++) begin
        logic [12:0] rem_sum;
        rem_sum = {1'b0, hom_r[axis]} + {1'b0, mesh_r[2*c+axis]};
        sum_part[c][axis]  <= 24'($signed(hom_q[axis])) + 24'($signed(mesh_q[2*c+axis]));
        sum_carry[c][axis] <= rem_sum >= n;
      end
    end
  end

  // ==========================================================================
  // Carry add and range check
  // ==========================================================================
  always_ff @(posedge clk) begin
    logic out_of_range;
    out_of_range = sum_outside;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int axis = 0; axis < 2; axis++) begin
        coord_sum_t s;
        s = sum_part[c][axis] + 24'(sum_carry[c][axis]);
        if (s < CoordLow || s >= CoordHigh) begin
          out_of_range = 1'b1;
        end
        if (axis == 0) begin
          coord[c].u <= COORD_W'(s);
        end else begin
          coord[c].v <= COORD_W'(s);
        end
      end
    end
    outside <= out_of_range;
  end

endmodule
