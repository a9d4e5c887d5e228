// ============================================================================
// pa_mesh_records_flat.sv : step and start record FIFOs of the mesh walk
// ============================================================================

module pa_mesh_records_flat (
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Slot control and records
    // ========================================================================
    input  logic             clear,
    input  logic             issue_step,
    input  logic             issue_start,
    input  logic             push_step,
    input  logic             push_start,
    input  logic [5:0][29:0] record,
    output logic             step_room,
    output logic             start_room,

    // ========================================================================
    // Row steps and starts
    // ========================================================================
    output logic             step_valid,
    output logic [5:0][29:0] step_data,
    input  logic             step_pop,
    output logic             start_valid,
    output logic [5:0][29:0] start_data,
    input  logic             start_pop,
    output logic [     18:0] produced
);

  // ==========================================================================
  // Record FIFOs
  // ==========================================================================
  pa_mesh_records u_records (
      .clk        (clk_core),
      .rst_n      (rst_core_n),
      .clear      (clear),
      .issue_step (issue_step),
      .issue_start(issue_start),
      .push_step  (push_step),
      .push_start (push_start),
      .record     (record),
      .step_room  (step_room),
      .start_room (start_room),
      .step_valid (step_valid),
      .step_data  (step_data),
      .step_pop   (step_pop),
      .start_valid(start_valid),
      .start_data (start_data),
      .start_pop  (start_pop),
      .produced   (produced)
  );

endmodule
