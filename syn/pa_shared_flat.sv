// ============================================================================
// pa_shared_flat.sv : top-level shared units without the eyes
// ============================================================================

module pa_shared_flat
  import pa_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,
    input logic clk_disp,
    input logic rst_disp_n,

    // ========================================================================
    // APB and interrupts
    // ========================================================================
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic [  NUM_EYES-1:0] irq,

    // ========================================================================
    // Display timing
    // ========================================================================
    output logic                   disp_running,
    output logic                   disp_frame_start,
    output logic [FRAME_NUM_W-1:0] disp_frame_num,
    output logic                   disp_active,
    output logic                   disp_sof,
    output logic                   disp_sol,
    output logic                   disp_eol,

    // ========================================================================
    // Eye side, one entry per eye
    // ========================================================================
    input  logic        [NUM_EYES-1:0]                               eye_in_frame,
    output eye_cfg_t    [NUM_EYES-1:0]                               eye_cfg,
    output disp_cfg_t   [NUM_EYES-1:0]                               eye_disp,
    output logic        [NUM_EYES-1:0]                               eye_enable,
    output logic        [NUM_EYES-1:0]                               eye_disp_in_reset,
    output logic        [NUM_EYES-1:0]                               eye_frame_start,
    output logic        [NUM_EYES-1:0][FRAME_NUM_W-1:0]              eye_frame_num,
    output logic        [NUM_EYES-1:0]                               eye_slice_latch,
    output logic        [NUM_EYES-1:0][    SLICE_W-1:0]              eye_latch_slice,
    output pose_t       [NUM_EYES-1:0][            1:0]              eye_pose,
    output logic        [NUM_EYES-1:0][            1:0][SLICE_W-1:0] eye_pose_slice,
    output logic        [NUM_EYES-1:0][            1:0]              eye_pose_valid,
    output pose_t       [NUM_EYES-1:0]                               eye_pose_committed,
    output logic        [NUM_EYES-1:0]                               eye_pose_commit,
    input  logic        [NUM_EYES-1:0][      IRQ_W-1:0]              eye_evt,
    output logic        [NUM_EYES-1:0][  CNT_IDX_W-1:0]              eye_cnt_idx,
    input  logic        [NUM_EYES-1:0][      CNT_W-1:0]              eye_cnt_value,
    output logic        [NUM_EYES-1:0]                               eye_cnt_clear,
    output logic        [NUM_EYES-1:0]                               eye_dbg_req_valid,
    input  logic        [NUM_EYES-1:0]                               eye_dbg_req_ready,
    output dbg_target_e [NUM_EYES-1:0]                               eye_dbg_req_target,
    output logic        [NUM_EYES-1:0][ DBG_ADDR_W-1:0]              eye_dbg_req_addr,
    input  logic        [NUM_EYES-1:0]                               eye_dbg_rsp_valid,
    input  logic        [NUM_EYES-1:0][ AXI_DATA_W-1:0]              eye_dbg_rsp_data,
    input  logic        [NUM_EYES-1:0]                               eye_dbg_rsp_err
);

  pa_apb_if apb ();
  pa_disp_if disp ();
  pa_cfg_if cfg[NUM_EYES] ();
  pa_cnt_if cnt[NUM_EYES] ();
  pa_dbg_if dbg[NUM_EYES] ();

  logic                        disp_en;
  disp_cfg_t                   disp_cfg;
  logic                        frame_start;
  logic      [FRAME_NUM_W-1:0] frame_num;
  logic                        slice_latch;
  logic      [    SLICE_W-1:0] latch_slice;
  logic                        core_running;
  logic                        disp_in_reset;

  // ==========================================================================
  // Interface ties
  // ==========================================================================
  assign apb.psel         = psel;
  assign apb.penable      = penable;
  assign apb.pwrite       = pwrite;
  assign apb.paddr        = paddr;
  assign apb.pwdata       = pwdata;
  assign apb.pstrb        = pstrb;
  assign apb.pprot        = pprot;
  assign prdata           = apb.prdata;
  assign pready           = apb.pready;
  assign pslverr          = apb.pslverr;

  assign disp_running     = disp.running;
  assign disp_frame_start = disp.frame_start;
  assign disp_frame_num   = disp.frame_num;
  assign disp_active      = disp.active;
  assign disp_sof         = disp.sof;
  assign disp_sol         = disp.sol;
  assign disp_eol         = disp.eol;

  for (genvar e = 0; e < NUM_EYES; e++) begin : g_eye
    assign eye_cfg[e]            = cfg[e].cfg;
    assign eye_disp[e]           = cfg[e].disp;
    assign eye_enable[e]         = cfg[e].enable;
    assign eye_disp_in_reset[e]  = cfg[e].disp_in_reset;
    assign eye_frame_start[e]    = cfg[e].frame_start;
    assign eye_frame_num[e]      = cfg[e].frame_num;
    assign eye_slice_latch[e]    = cfg[e].slice_latch;
    assign eye_latch_slice[e]    = cfg[e].latch_slice;
    assign eye_pose[e]           = cfg[e].pose;
    assign eye_pose_slice[e]     = cfg[e].pose_slice;
    assign eye_pose_valid[e]     = cfg[e].pose_valid;
    assign eye_pose_committed[e] = cfg[e].pose_committed;
    assign eye_pose_commit[e]    = cfg[e].pose_commit;
    assign cfg[e].evt            = eye_evt[e];

    assign eye_cnt_idx[e]        = cnt[e].idx;
    assign eye_cnt_clear[e]      = cnt[e].clear;
    assign cnt[e].value          = eye_cnt_value[e];

    assign eye_dbg_req_valid[e]  = dbg[e].req_valid;
    assign eye_dbg_req_target[e] = dbg[e].req_target;
    assign eye_dbg_req_addr[e]   = dbg[e].req_addr;
    assign dbg[e].req_ready      = eye_dbg_req_ready[e];
    assign dbg[e].rsp_valid      = eye_dbg_rsp_valid[e];
    assign dbg[e].rsp_data       = eye_dbg_rsp_data[e];
    assign dbg[e].rsp_err        = eye_dbg_rsp_err[e];
  end

  // ==========================================================================
  // Register file and display timing
  // ==========================================================================
  pa_regs u_regs (
      .clk          (clk_core),
      .rst_n        (rst_core_n),
      .apb          (apb),
      .disp_en      (disp_en),
      .disp_cfg     (disp_cfg),
      .frame_start  (frame_start),
      .frame_num    (frame_num),
      .slice_latch  (slice_latch),
      .latch_slice  (latch_slice),
      .disp_running (core_running),
      .disp_in_reset(disp_in_reset),
      .eye_in_frame (eye_in_frame),
      .cfg0         (cfg[0]),
      .cfg1         (cfg[1]),
      .cnt0         (cnt[0]),
      .cnt1         (cnt[1]),
      .dbg0         (dbg[0]),
      .dbg1         (dbg[1]),
      .irq          (irq)
  );

  pa_disp_timing u_disp_timing (
      .clk_disp          (clk_disp),
      .rst_disp_n        (rst_disp_n),
      .clk_core          (clk_core),
      .rst_core_n        (rst_core_n),
      .disp_en           (disp_en),
      .disp_cfg          (disp_cfg),
      .disp              (disp),
      .core_frame_start  (frame_start),
      .core_frame_num    (frame_num),
      .core_slice_latch  (slice_latch),
      .core_slice        (latch_slice),
      .core_running      (core_running),
      .core_disp_in_reset(disp_in_reset)
  );

endmodule
