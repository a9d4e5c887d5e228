// ============================================================================
// pa_lsr_top.sv : dual-eye late-stage reprojection engine
// ============================================================================

module pa_lsr_top
  import pa_pkg::*;
(
    // Clocks, resets and interrupts
    input  logic clk_core,
    input  logic rst_core_n,
    input  logic clk_disp,
    input  logic rst_disp_n,
    output logic irq_eye0,
    output logic irq_eye1,

    // APB4 subordinate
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

    // AXI4 read manager, eye 0
    output logic                  m0_arvalid,
    input  logic                  m0_arready,
    output logic [AXI_ADDR_W-1:0] m0_araddr,
    output logic [  AXI_ID_W-1:0] m0_arid,
    output logic [ AXI_LEN_W-1:0] m0_arlen,
    output logic [           2:0] m0_arsize,
    output logic [           1:0] m0_arburst,
    output logic                  m0_arlock,
    output logic [           3:0] m0_arcache,
    output logic [           2:0] m0_arprot,
    output logic [           3:0] m0_arqos,
    input  logic                  m0_rvalid,
    output logic                  m0_rready,
    input  logic [AXI_DATA_W-1:0] m0_rdata,
    input  logic [  AXI_ID_W-1:0] m0_rid,
    input  logic [           1:0] m0_rresp,
    input  logic                  m0_rlast,

    // AXI4 read manager, eye 1
    output logic                  m1_arvalid,
    input  logic                  m1_arready,
    output logic [AXI_ADDR_W-1:0] m1_araddr,
    output logic [  AXI_ID_W-1:0] m1_arid,
    output logic [ AXI_LEN_W-1:0] m1_arlen,
    output logic [           2:0] m1_arsize,
    output logic [           1:0] m1_arburst,
    output logic                  m1_arlock,
    output logic [           3:0] m1_arcache,
    output logic [           2:0] m1_arprot,
    output logic [           3:0] m1_arqos,
    input  logic                  m1_rvalid,
    output logic                  m1_rready,
    input  logic [AXI_DATA_W-1:0] m1_rdata,
    input  logic [  AXI_ID_W-1:0] m1_rid,
    input  logic [           1:0] m1_rresp,
    input  logic                  m1_rlast,

    // Pixel stream, eye 0
    output logic              pix0_valid,
    output logic [QUAD_W-1:0] pix0_data,
    output logic              pix0_sof,
    output logic              pix0_sol,
    output logic              pix0_eol,

    // Pixel stream, eye 1
    output logic              pix1_valid,
    output logic [QUAD_W-1:0] pix1_data,
    output logic              pix1_sof,
    output logic              pix1_sol,
    output logic              pix1_eol
);

  // ==========================================================================
  // Interfaces
  // ==========================================================================
  pa_apb_if apb ();
  pa_disp_if disp ();
  pa_cfg_if cfg0 ();
  pa_cfg_if cfg1 ();
  pa_cnt_if cnt0 ();
  pa_cnt_if cnt1 ();
  pa_dbg_if dbg0 ();
  pa_dbg_if dbg1 ();
  pa_axi_if axi0 ();
  pa_axi_if axi1 ();
  pa_stream_if stream0 ();
  pa_stream_if stream1 ();

  // ==========================================================================
  // APB port
  // ==========================================================================
  assign apb.psel     = psel;
  assign apb.penable  = penable;
  assign apb.pwrite   = pwrite;
  assign apb.paddr    = paddr;
  assign apb.pwdata   = pwdata;
  assign apb.pstrb    = pstrb;
  assign apb.pprot    = pprot;
  assign prdata       = apb.prdata;
  assign pready       = apb.pready;
  assign pslverr      = apb.pslverr;

  // ==========================================================================
  // AXI ports
  // ==========================================================================
  assign m0_arvalid   = axi0.arvalid;
  assign axi0.arready = m0_arready;
  assign m0_araddr    = axi0.araddr;
  assign m0_arid      = axi0.arid;
  assign m0_arlen     = axi0.arlen;
  assign m0_arsize    = axi0.arsize;
  assign m0_arburst   = axi0.arburst;
  assign m0_arlock    = axi0.arlock;
  assign m0_arcache   = axi0.arcache;
  assign m0_arprot    = axi0.arprot;
  assign m0_arqos     = axi0.arqos;
  assign axi0.rvalid  = m0_rvalid;
  assign m0_rready    = axi0.rready;
  assign axi0.rdata   = m0_rdata;
  assign axi0.rid     = m0_rid;
  assign axi0.rresp   = m0_rresp;
  assign axi0.rlast   = m0_rlast;

  assign m1_arvalid   = axi1.arvalid;
  assign axi1.arready = m1_arready;
  assign m1_araddr    = axi1.araddr;
  assign m1_arid      = axi1.arid;
  assign m1_arlen     = axi1.arlen;
  assign m1_arsize    = axi1.arsize;
  assign m1_arburst   = axi1.arburst;
  assign m1_arlock    = axi1.arlock;
  assign m1_arcache   = axi1.arcache;
  assign m1_arprot    = axi1.arprot;
  assign m1_arqos     = axi1.arqos;
  assign axi1.rvalid  = m1_rvalid;
  assign m1_rready    = axi1.rready;
  assign axi1.rdata   = m1_rdata;
  assign axi1.rid     = m1_rid;
  assign axi1.rresp   = m1_rresp;
  assign axi1.rlast   = m1_rlast;

  // ==========================================================================
  // Pixel streams
  // ==========================================================================
  assign pix0_valid   = stream0.valid;
  assign pix0_data    = stream0.data;
  assign pix0_sof     = stream0.sof;
  assign pix0_sol     = stream0.sol;
  assign pix0_eol     = stream0.eol;

  assign pix1_valid   = stream1.valid;
  assign pix1_data    = stream1.data;
  assign pix1_sof     = stream1.sof;
  assign pix1_sol     = stream1.sol;
  assign pix1_eol     = stream1.eol;

  // ==========================================================================
  // Register file and display timing
  // ==========================================================================
  logic                        disp_en;
  disp_cfg_t                   disp_cfg;
  logic                        frame_start;
  logic      [FRAME_NUM_W-1:0] frame_num;
  logic                        slice_latch;
  logic      [    SLICE_W-1:0] latch_slice;
  logic                        disp_running;
  logic                        disp_in_reset;
  logic      [   NUM_EYES-1:0] eye_in_frame;
  logic      [   NUM_EYES-1:0] irq;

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
      .disp_running (disp_running),
      .disp_in_reset(disp_in_reset),
      .eye_in_frame (eye_in_frame),
      .cfg0         (cfg0),
      .cfg1         (cfg1),
      .cnt0         (cnt0),
      .cnt1         (cnt1),
      .dbg0         (dbg0),
      .dbg1         (dbg1),
      .irq          (irq)
  );

  assign irq_eye0 = irq[0];
  assign irq_eye1 = irq[1];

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
      .core_running      (disp_running),
      .core_disp_in_reset(disp_in_reset)
  );

  // ==========================================================================
  // Eyes
  // ==========================================================================
  pa_eye u_eye0 (
      .clk_core  (clk_core),
      .rst_core_n(rst_core_n),
      .clk_disp  (clk_disp),
      .rst_disp_n(rst_disp_n),
      .cfg       (cfg0),
      .cnt       (cnt0),
      .dbg       (dbg0),
      .axi       (axi0),
      .disp      (disp),
      .stream    (stream0),
      .in_frame  (eye_in_frame[0])
  );

  pa_eye u_eye1 (
      .clk_core  (clk_core),
      .rst_core_n(rst_core_n),
      .clk_disp  (clk_disp),
      .rst_disp_n(rst_disp_n),
      .cfg       (cfg1),
      .cnt       (cnt1),
      .dbg       (dbg1),
      .axi       (axi1),
      .disp      (disp),
      .stream    (stream1),
      .in_frame  (eye_in_frame[1])
  );

endmodule
