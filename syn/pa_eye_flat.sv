// ============================================================================
// pa_eye_flat.sv : flat-port wrapper of one eye for synthesis
// ============================================================================

module pa_eye_flat
  import pa_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,
    input logic clk_disp,
    input logic rst_disp_n,

    // ========================================================================
    // Configuration and events
    // ========================================================================
    input  eye_cfg_t                                 cfg_cfg,
    input  disp_cfg_t                                cfg_disp,
    input  logic                                     cfg_enable,
    input  logic                                     cfg_disp_in_reset,
    input  logic                                     cfg_frame_start,
    input  logic      [FRAME_NUM_W-1:0]              cfg_frame_num,
    input  logic                                     cfg_slice_latch,
    input  logic      [    SLICE_W-1:0]              cfg_latch_slice,
    input  pose_t     [            1:0]              cfg_pose,
    input  logic      [            1:0][SLICE_W-1:0] cfg_pose_slice,
    input  logic      [            1:0]              cfg_pose_valid,
    input  pose_t                                    cfg_pose_committed,
    input  logic                                     cfg_pose_commit,
    output logic      [      IRQ_W-1:0]              cfg_evt,

    // ========================================================================
    // Counters and debug
    // ========================================================================
    input  logic        [ CNT_IDX_W-1:0] cnt_idx,
    output logic        [     CNT_W-1:0] cnt_value,
    input  logic                         cnt_clear,
    input  logic                         dbg_req_valid,
    output logic                         dbg_req_ready,
    input  dbg_target_e                  dbg_req_target,
    input  logic        [DBG_ADDR_W-1:0] dbg_req_addr,
    output logic                         dbg_rsp_valid,
    output logic        [AXI_DATA_W-1:0] dbg_rsp_data,
    output logic                         dbg_rsp_err,

    // ========================================================================
    // AXI read manager
    // ========================================================================
    output logic                  axi_arvalid,
    input  logic                  axi_arready,
    output logic [AXI_ADDR_W-1:0] axi_araddr,
    output logic [  AXI_ID_W-1:0] axi_arid,
    output logic [ AXI_LEN_W-1:0] axi_arlen,
    output logic [           2:0] axi_arsize,
    output logic [           1:0] axi_arburst,
    output logic                  axi_arlock,
    output logic [           3:0] axi_arcache,
    output logic [           2:0] axi_arprot,
    output logic [           3:0] axi_arqos,
    input  logic                  axi_rvalid,
    output logic                  axi_rready,
    input  logic [AXI_DATA_W-1:0] axi_rdata,
    input  logic [  AXI_ID_W-1:0] axi_rid,
    input  logic [           1:0] axi_rresp,
    input  logic                  axi_rlast,

    // ========================================================================
    // Display side
    // ========================================================================
    input  logic                   disp_running,
    input  logic                   disp_frame_start,
    input  logic [FRAME_NUM_W-1:0] disp_frame_num,
    input  logic                   disp_active,
    input  logic                   disp_sof,
    input  logic                   disp_sol,
    input  logic                   disp_eol,
    output logic                   pix_valid,
    output logic [     QUAD_W-1:0] pix_data,
    output logic                   pix_sof,
    output logic                   pix_sol,
    output logic                   pix_eol,

    output logic in_frame
);

  pa_cfg_if cfg ();
  pa_cnt_if cnt ();
  pa_dbg_if dbg ();
  pa_axi_if axi ();
  pa_disp_if disp ();
  pa_stream_if stream ();

  // ==========================================================================
  // Interface ties
  // ==========================================================================
  assign cfg.cfg            = cfg_cfg;
  assign cfg.disp           = cfg_disp;
  assign cfg.enable         = cfg_enable;
  assign cfg.disp_in_reset  = cfg_disp_in_reset;
  assign cfg.frame_start    = cfg_frame_start;
  assign cfg.frame_num      = cfg_frame_num;
  assign cfg.slice_latch    = cfg_slice_latch;
  assign cfg.latch_slice    = cfg_latch_slice;
  assign cfg.pose           = cfg_pose;
  assign cfg.pose_slice     = cfg_pose_slice;
  assign cfg.pose_valid     = cfg_pose_valid;
  assign cfg.pose_committed = cfg_pose_committed;
  assign cfg.pose_commit    = cfg_pose_commit;
  assign cfg_evt            = cfg.evt;

  assign cnt.idx            = cnt_idx;
  assign cnt.clear          = cnt_clear;
  assign cnt_value          = cnt.value;

  assign dbg.req_valid      = dbg_req_valid;
  assign dbg.req_target     = dbg_req_target;
  assign dbg.req_addr       = dbg_req_addr;
  assign dbg_req_ready      = dbg.req_ready;
  assign dbg_rsp_valid      = dbg.rsp_valid;
  assign dbg_rsp_data       = dbg.rsp_data;
  assign dbg_rsp_err        = dbg.rsp_err;

  assign axi_arvalid        = axi.arvalid;
  assign axi.arready        = axi_arready;
  assign axi_araddr         = axi.araddr;
  assign axi_arid           = axi.arid;
  assign axi_arlen          = axi.arlen;
  assign axi_arsize         = axi.arsize;
  assign axi_arburst        = axi.arburst;
  assign axi_arlock         = axi.arlock;
  assign axi_arcache        = axi.arcache;
  assign axi_arprot         = axi.arprot;
  assign axi_arqos          = axi.arqos;
  assign axi.rvalid         = axi_rvalid;
  assign axi_rready         = axi.rready;
  assign axi.rdata          = axi_rdata;
  assign axi.rid            = axi_rid;
  assign axi.rresp          = axi_rresp;
  assign axi.rlast          = axi_rlast;

  assign disp.running       = disp_running;
  assign disp.frame_start   = disp_frame_start;
  assign disp.frame_num     = disp_frame_num;
  assign disp.active        = disp_active;
  assign disp.sof           = disp_sof;
  assign disp.sol           = disp_sol;
  assign disp.eol           = disp_eol;

  assign pix_valid          = stream.valid;
  assign pix_data           = stream.data;
  assign pix_sof            = stream.sof;
  assign pix_sol            = stream.sol;
  assign pix_eol            = stream.eol;

  // ==========================================================================
  // Eye
  // ==========================================================================
  pa_eye u_eye (
      .clk_core  (clk_core),
      .rst_core_n(rst_core_n),
      .clk_disp  (clk_disp),
      .rst_disp_n(rst_disp_n),
      .cfg       (cfg),
      .cnt       (cnt),
      .dbg       (dbg),
      .axi       (axi),
      .disp      (disp),
      .stream    (stream),
      .in_frame  (in_frame)
  );

endmodule
