// ============================================================================
// pa_regs.sv : APB register file
// ============================================================================

module pa_regs
  import pa_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
          pa_apb_if.sub apb,

    // Display timing
    output logic                        disp_en,
    output disp_cfg_t                   disp_cfg,
    input  logic                        frame_start,
    input  logic      [FRAME_NUM_W-1:0] frame_num,
    input  logic                        slice_latch,
    input  logic      [    SLICE_W-1:0] latch_slice,
    input  logic                        disp_running,
    input  logic                        disp_in_reset,

    // Eyes
    input  logic          [NUM_EYES-1:0] eye_in_frame,
           pa_cfg_if.regs                cfg0,
           pa_cfg_if.regs                cfg1,
           pa_cnt_if.regs                cnt0,
           pa_cnt_if.regs                cnt1,
           pa_dbg_if.regs                dbg0,
           pa_dbg_if.regs                dbg1,
    output logic          [NUM_EYES-1:0] irq
);

  typedef logic [APB_DATA_W-1:0] word_t;

  // ==========================================================================
  // Global registers
  // ==========================================================================
  localparam logic [11:0] OfsId = 12'h000;
  localparam logic [11:0] OfsVersion = 12'h004;
  localparam logic [11:0] OfsCtrl = 12'h008;
  localparam logic [11:0] OfsStatus = 12'h00C;
  localparam logic [11:0] OfsHact = 12'h010;
  localparam logic [11:0] OfsHtot = 12'h014;
  localparam logic [11:0] OfsVact = 12'h018;
  localparam logic [11:0] OfsVtot = 12'h01C;
  localparam logic [11:0] OfsLatchLead = 12'h020;

  localparam word_t BlockId = 32'h5041_4C53;
  localparam word_t BlockVersion = 32'h0001_0000;

  localparam logic [3:0] PageGlobal = 4'h0;
  localparam logic [3:0] PageEye0 = 4'h1;
  localparam logic [3:0] PageEye1 = 4'h2;

  localparam disp_cfg_t DispReset = '{
      hact: OUT_QX_W'(768),
      htot: HTOT_W'(780),
      vact: OUT_Y_W'(3072),
      vtot: VTOT_W'(3100),
      latch_lead: LEAD_W'(1560)
  };

  // ==========================================================================
  // APB decode
  // ==========================================================================
  logic  [ 3:0] page;
  logic  [11:0] offset;
  logic  [11:0] word;
  logic         access;
  logic         write;
  logic         mapped;
  logic         global_mapped;
  word_t        global_word;
  word_t        eye_rdata     [NUM_EYES];
  logic         eye_mapped    [NUM_EYES];
  logic         ready;

  assign page   = apb.paddr[15:12];
  assign offset = apb.paddr[11:0];
  assign word   = {offset[11:2], 2'b00};
  assign access = apb.psel && apb.penable && ready;
  assign write  = access && apb.pwrite && mapped;

  always_comb begin
    case (page)
      PageGlobal: mapped = global_mapped;
      PageEye0:   mapped = eye_mapped[0];
      PageEye1:   mapped = eye_mapped[1];
      default:    mapped = 1'b0;
    endcase
  end

  // pready follows the reset input, so it is low from the first clock of a
  // reset and high in the first access phase after it.
  assign ready = rst_n;

  assign apb.pready = ready;
  assign apb.pslverr = access && !mapped;

  always_comb begin
    case (page)
      PageGlobal: apb.prdata = global_word;
      PageEye0:   apb.prdata = eye_rdata[0];
      PageEye1:   apb.prdata = eye_rdata[1];
      default:    apb.prdata = '0;
    endcase
  end

  // ==========================================================================
  // Global read mux
  // ==========================================================================
  logic [NUM_EYES-1:0] eye_en;

  always_comb begin
    global_word   = '0;
    global_mapped = 1'b1;
    case (word)
      OfsId:        global_word = BlockId;
      OfsVersion:   global_word = BlockVersion;
      OfsCtrl:      global_word[2:0] = {eye_en, disp_en};
      OfsStatus:    global_word[2:0] = {eye_in_frame, disp_running};
      OfsHact:      global_word[OUT_QX_W-1:0] = disp_cfg.hact;
      OfsHtot:      global_word[HTOT_W-1:0] = disp_cfg.htot;
      OfsVact:      global_word[OUT_Y_W-1:0] = disp_cfg.vact;
      OfsVtot:      global_word[VTOT_W-1:0] = disp_cfg.vtot;
      OfsLatchLead: global_word[LEAD_W-1:0] = disp_cfg.latch_lead;
      default:      global_mapped = 1'b0;
    endcase
  end

  // ==========================================================================
  // Global writes
  // ==========================================================================
  word_t merged;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = apb.pstrb[b] ? apb.pwdata[8*b+:8] : global_word[8*b+:8];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      disp_en  <= 1'b0;
      eye_en   <= '0;
      disp_cfg <= DispReset;
    end else if (write && page == PageGlobal) begin
      case (word)
        OfsCtrl: begin
          disp_en <= merged[0];
          eye_en  <= merged[2:1];
        end
        OfsHact:      disp_cfg.hact <= merged[OUT_QX_W-1:0];
        OfsHtot:      disp_cfg.htot <= merged[HTOT_W-1:0];
        OfsVact:      disp_cfg.vact <= merged[OUT_Y_W-1:0];
        OfsVtot:      disp_cfg.vtot <= merged[VTOT_W-1:0];
        OfsLatchLead: disp_cfg.latch_lead <= merged[LEAD_W-1:0];
        default:      ;
      endcase
    end
  end

  // ==========================================================================
  // Eyes
  // ==========================================================================
  pa_regs_eye u_eye0 (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_en        (write && page == PageEye0),
      .offset       (offset[11:2]),
      .wdata        (apb.pwdata),
      .wstrb        (apb.pstrb),
      .rdata        (eye_rdata[0]),
      .mapped       (eye_mapped[0]),
      .disp         (disp_cfg),
      .enable       (eye_en[0]),
      .disp_in_reset(disp_in_reset),
      .frame_start  (frame_start),
      .frame_num    (frame_num),
      .slice_latch  (slice_latch),
      .latch_slice  (latch_slice),
      .cfg          (cfg0),
      .cnt          (cnt0),
      .dbg          (dbg0),
      .irq          (irq[0])
  );

  pa_regs_eye u_eye1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_en        (write && page == PageEye1),
      .offset       (offset[11:2]),
      .wdata        (apb.pwdata),
      .wstrb        (apb.pstrb),
      .rdata        (eye_rdata[1]),
      .mapped       (eye_mapped[1]),
      .disp         (disp_cfg),
      .enable       (eye_en[1]),
      .disp_in_reset(disp_in_reset),
      .frame_start  (frame_start),
      .frame_num    (frame_num),
      .slice_latch  (slice_latch),
      .latch_slice  (latch_slice),
      .cfg          (cfg1),
      .cnt          (cnt1),
      .dbg          (dbg1),
      .irq          (irq[1])
  );

  // verilator lint_off UNUSEDSIGNAL
  // pprot is ignored, paddr bits 1:0 are not decoded and the global
  // registers are at most 13 bits wide.
  logic unused_apb;
  assign unused_apb = ^{apb.pprot, offset[1:0], merged[31:13]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
