// ============================================================================
// pa_layer_fetch_flat.sv : flat-port wrapper of the layer fetch for layout
// ============================================================================

module pa_layer_fetch_flat
  import pa_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Frame control and configuration
    // ========================================================================
    input logic                        frame_flush,
    input logic                        frame_run,
    input logic                        frame_abort,
    input logic      [FRAME_NUM_W-1:0] frame_num,
    input eye_cfg_t                    cfg,
    input disp_cfg_t                   timing_cfg,

    // ========================================================================
    // Layer row reads
    // ========================================================================
    output logic                  rd_req_valid,
    input  logic                  rd_req_ready,
    output logic [AXI_ADDR_W-1:0] rd_req_addr,
    output logic [ AXI_LEN_W-1:0] rd_req_len,
    output logic [  RD_TAG_W-1:0] rd_req_tag,
    input  logic                  rd_rsp_valid,
    input  logic [  RD_TAG_W-1:0] rd_rsp_tag,
    input  logic [AXI_DATA_W-1:0] rd_rsp_data,
    input  logic                  rd_rsp_last,
    input  logic                  rd_rsp_err,

    // ========================================================================
    // Layer quads
    // ========================================================================
    output logic  [NUM_LAYERS-1:0]               layer_valid,
    input  logic  [NUM_LAYERS-1:0]               layer_ready,
    output rgba_t [NUM_LAYERS-1:0][QUAD_PIX-1:0] layer_data,
    output logic  [NUM_LAYERS-1:0]               layer_err,

    output logic err_evt
);

  pa_frame_if frame ();
  pa_rd_if rd ();
  pa_layer_if layers ();

  // ==========================================================================
  // Interface ties
  // ==========================================================================
  assign frame.flush  = frame_flush;
  assign frame.run    = frame_run;
  assign frame.abort  = frame_abort;
  assign frame.frame  = frame_num;

  assign rd_req_valid = rd.req_valid;
  assign rd_req_addr  = rd.req_addr;
  assign rd_req_len   = rd.req_len;
  assign rd_req_tag   = rd.req_tag;
  assign rd.req_ready = rd_req_ready;
  assign rd.rsp_valid = rd_rsp_valid;
  assign rd.rsp_tag   = rd_rsp_tag;
  assign rd.rsp_data  = rd_rsp_data;
  assign rd.rsp_last  = rd_rsp_last;
  assign rd.rsp_err   = rd_rsp_err;

  assign layer_valid  = layers.valid;
  assign layer_data   = layers.data;
  assign layer_err    = layers.err;
  assign layers.ready = layer_ready;

  // ==========================================================================
  // Layer fetch
  // ==========================================================================
  pa_layer_fetch u_layer_fetch (
      .clk    (clk_core),
      .rst_n  (rst_core_n),
      .frame  (frame),
      .cfg    (cfg),
      .disp   (timing_cfg),
      .rd     (rd),
      .layers (layers),
      .err_evt(err_evt)
  );

endmodule
