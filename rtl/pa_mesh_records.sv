// ============================================================================
// pa_mesh_records.sv : step and start record FIFOs of the mesh walk
// ============================================================================

module pa_mesh_records
  import pa_pkg::*;
#(
    parameter  int unsigned STEP_DEPTH  = 32,
    parameter  int unsigned START_DEPTH = 4,
    localparam int unsigned PRODUCED_W  = 19
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  clear,
    input  logic                                  issue_step,
    input  logic                                  issue_start,
    input  logic                                  push_step,
    input  logic                                  push_start,
    input  logic [ MESH_AXES-1:0][MESH_REC_W-1:0] record,
    output logic                                  step_room,
    output logic                                  start_room,
    output logic                                  step_valid,
    output logic [ MESH_AXES-1:0][MESH_REC_W-1:0] step_data,
    input  logic                                  step_pop,
    output logic                                  start_valid,
    output logic [ MESH_AXES-1:0][MESH_REC_W-1:0] start_data,
    input  logic                                  start_pop,
    output logic [PRODUCED_W-1:0]                 produced
);

  localparam int unsigned StepCountW = $clog2(STEP_DEPTH + 1);
  localparam int unsigned StartCountW = $clog2(START_DEPTH + 1);

  // ==========================================================================
  // Slot credit
  // ==========================================================================
  logic [ StepCountW-1:0] step_count;
  logic [StartCountW-1:0] start_count;
  logic [ StepCountW-1:0] step_inflight;
  logic [StartCountW-1:0] start_inflight;

  assign step_room  = (32'(step_count) + 32'(step_inflight)) < STEP_DEPTH;
  assign start_room = (32'(start_count) + 32'(start_inflight)) < START_DEPTH;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      step_inflight  <= '0;
      start_inflight <= '0;
      produced       <= '0;
    end else begin
      step_inflight  <= step_inflight + StepCountW'(issue_step) - StepCountW'(push_step);
      start_inflight <= start_inflight + StartCountW'(issue_start) - StartCountW'(push_start);
      produced       <= produced + PRODUCED_W'(push_step);
    end
  end

  // ==========================================================================
  // Record FIFOs
  // ==========================================================================
  // The slot credit keeps both FIFOs from filling, so in_ready is not used.
  // verilator lint_off PINCONNECTEMPTY
  pa_fifo #(
      .DEPTH(STEP_DEPTH),
      .WIDTH(MESH_AXES * MESH_REC_W)
  ) u_step_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (clear),
      .in_valid (push_step),
      .in_ready (),
      .in_data  (record),
      .out_valid(step_valid),
      .out_ready(step_pop),
      .out_data (step_data),
      .count    (step_count)
  );

  pa_fifo #(
      .DEPTH(START_DEPTH),
      .WIDTH(MESH_AXES * MESH_REC_W)
  ) u_start_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (clear),
      .in_valid (push_start),
      .in_ready (),
      .in_data  (record),
      .out_valid(start_valid),
      .out_ready(start_pop),
      .out_data (start_data),
      .count    (start_count)
  );
  // verilator lint_on PINCONNECTEMPTY

endmodule
