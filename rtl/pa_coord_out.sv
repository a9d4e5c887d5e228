// ============================================================================
// pa_coord_out.sv : output staging and FIFO of the coordinate generator
// ============================================================================

module pa_coord_out
  import pa_pkg::*;
#(
    parameter int unsigned OUT_DEPTH = 48
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              flush,
    input  logic                                              abort,
    input  logic        [                      OUT_Y_W-1:0] lines,
    input  logic                                              push,
    input  logic        [                  FRAME_NUM_W-1:0] sum_frame,
    input  logic        [                      OUT_Y_W-1:0] sum_line,
    input  logic        [                     OUT_QX_W-1:0] sum_qx,
    input  logic                                              sum_sof,
    input  logic                                              sum_eol,
    input  coord_t      [QUAD_PIX-1:0][NUM_CH-1:0]            coord,
    input  logic        [                     QUAD_PIX-1:0] oor,
    output logic                                              out_valid,
    input  logic                                              out_ready,
    output quad_coord_t                                       out_data,
    output logic        [        $clog2(OUT_DEPTH+1)-1:0] count,
    output logic                                              done
);

  // ==========================================================================
  // Output register
  // ==========================================================================
  quad_coord_t quad_out_reg;

  always_ff @(posedge clk) begin
    quad_out_reg.frame <= sum_frame;
    quad_out_reg.line  <= sum_line;
    quad_out_reg.qx    <= sum_qx;
    quad_out_reg.sof   <= sum_sof;
    quad_out_reg.eol   <= sum_eol;
  end

  assign quad_out_reg.oor   = oor;
  assign quad_out_reg.coord = coord;

  // ==========================================================================
  // Output FIFO
  // ==========================================================================
  logic fifo_valid;

  // The issue credit keeps the FIFO from filling, so in_ready is not used.
  // verilator lint_off PINCONNECTEMPTY
  pa_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(quad_coord_t))
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush || abort),
      .in_valid (push),
      .in_ready (),
      .in_data  (quad_out_reg),
      .out_valid(fifo_valid),
      .out_ready(out_ready && !abort),
      .out_data (out_data),
      .count    (count)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign out_valid = fifo_valid && !abort;

  // ==========================================================================
  // Frame done
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      done <= 1'b0;
    end else if (out_valid && out_ready && out_data.eol && out_data.line == lines - 1'b1) begin
      done <= 1'b1;
    end
  end

endmodule
