// ============================================================================
// pa_regs_eye.sv : per-eye shadow set, pose mailbox and interrupts
// ============================================================================

module pa_regs_eye
  import pa_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Decoded APB access
    input  logic                  wr_en,
    input  logic [          11:2] offset,
    input  logic [APB_DATA_W-1:0] wdata,
    input  logic [           3:0] wstrb,
    output logic [APB_DATA_W-1:0] rdata,
    output logic                  mapped,

    // Global state
    input disp_cfg_t                   disp,
    input logic                        enable,
    input logic                        disp_in_reset,
    input logic                        frame_start,
    input logic      [FRAME_NUM_W-1:0] frame_num,
    input logic                        slice_latch,
    input logic      [    SLICE_W-1:0] latch_slice,

    // Eye
           pa_cfg_if.regs cfg,
           pa_cnt_if.regs cnt,
           pa_dbg_if.regs dbg,
    output logic          irq
);

  typedef logic [APB_DATA_W-1:0] word_t;

  // ==========================================================================
  // Register offsets
  // ==========================================================================
  localparam logic [11:0] OfsCommit = 12'h000;
  localparam logic [11:0] OfsPrefetch = 12'h004;
  localparam logic [11:0] OfsEbBaseLo = 12'h010;
  localparam logic [11:0] OfsEbBaseHi = 12'h014;
  localparam logic [11:0] OfsHdrBaseLo = 12'h018;
  localparam logic [11:0] OfsHdrBaseHi = 12'h01C;
  localparam logic [11:0] OfsSrcSize = 12'h020;
  localparam logic [11:0] OfsBorderMode = 12'h024;
  localparam logic [11:0] OfsBorderColor = 12'h028;
  localparam logic [11:0] OfsFallbackColor = 12'h02C;
  localparam logic [11:0] OfsMeshBaseLo = 12'h030;
  localparam logic [11:0] OfsMeshBaseHi = 12'h034;
  localparam logic [11:0] OfsMeshCtrl = 12'h038;
  localparam logic [11:0] OfsDither = 12'h03C;
  localparam logic [11:0] OfsPoseTag = 12'h124;
  localparam logic [11:0] OfsPoseCommit = 12'h128;
  localparam logic [11:0] OfsPoseCommitted = 12'h12C;
  localparam logic [11:0] OfsPoseLatched0 = 12'h130;
  localparam logic [11:0] OfsPoseLatched1 = 12'h134;
  localparam logic [11:0] OfsIrqStatus = 12'h200;
  localparam logic [11:0] OfsIrqEnable = 12'h204;
  localparam logic [11:0] OfsCntClear = 12'h300;
  localparam logic [11:0] OfsDbgCtrl = 12'h500;
  localparam logic [11:0] OfsDbgAddrLo = 12'h504;
  localparam logic [11:0] OfsDbgAddrHi = 12'h508;

  // Layer l block at 0x040 + 0x20 l, coefficient k at 0x100 + 4 k,
  // counter k at 0x400 + 4 k, result word k at 0x520 + 4 k
  localparam logic [2:0] LayerBlock0 = 3'd2;
  localparam logic [2:0] LayerCtrl = 3'd0;
  localparam logic [2:0] LayerBaseLo = 3'd1;
  localparam logic [2:0] LayerBaseHi = 3'd2;
  localparam logic [2:0] LayerStride = 3'd3;
  localparam logic [2:0] LayerPos = 3'd4;
  localparam logic [2:0] LayerSize = 3'd5;
  localparam logic [3:0] PosePage = 4'h1;
  localparam logic [4:0] CounterPage = 5'h08;
  localparam logic [6:0] DbgDataBlock = 7'h29;

  localparam coef_t Unity = 32'h0001_0000;

  // ==========================================================================
  // Address decode
  // ==========================================================================
  logic [11:0] word;
  logic        layer_hit;
  logic [ 1:0] layer_idx;
  logic [ 2:0] layer_field;
  logic        coef_hit;
  logic [ 3:0] coef_idx;
  logic        counter_hit;
  logic        dbg_data_hit;
  logic [ 2:0] dbg_data_idx;

  assign word = {offset, 2'b00};
  assign layer_field = word[4:2];
  assign layer_idx = 2'(word[7:5] - LayerBlock0);
  assign layer_hit    = (word[11:8] == 4'h0) && (word[7:5] >= LayerBlock0) &&
                        (word[7:5] < LayerBlock0 + 3'(NUM_LAYERS)) && (layer_field <= LayerSize);
  assign coef_idx = word[5:2];
  assign coef_hit = (word[11:8] == PosePage) && (word[7:2] < 6'(NUM_COEF));
  assign counter_hit = word[11:7] == CounterPage;
  assign dbg_data_hit = word[11:5] == DbgDataBlock;
  assign dbg_data_idx = word[4:2];

  assign cnt.idx = word[CNT_IDX_W+1:2];

  // ==========================================================================
  // State
  // ==========================================================================
  eye_cfg_t                                  pending;
  eye_cfg_t                                  active;
  logic                                      commit;

  coef_t                                     staging        [NUM_COEF];
  logic        [POSE_TAG_W-1:0]              staging_tag;
  pose_t                                     committed;
  pose_t       [           1:0]              latched;
  logic        [           1:0][SLICE_W-1:0] latched_slice;
  logic        [           1:0]              latched_valid;

  logic        [     IRQ_W-1:0]              irq_status;
  logic        [     IRQ_W-1:0]              irq_enable;

  logic                                      dbg_busy;
  logic                                      dbg_done;
  logic                                      dbg_err;
  logic                                      dbg_req;
  dbg_target_e                               dbg_target;
  dbg_target_e                               dbg_req_target;
  logic        [DBG_ADDR_W-1:0]              dbg_addr;
  logic        [DBG_ADDR_W-1:0]              dbg_req_addr;
  logic        [AXI_DATA_W-1:0]              dbg_data;

  function automatic word_t merge(word_t old, word_t data, logic [3:0] strb);
    word_t result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return result;
  endfunction

  function automatic word_t latched_word(logic [POSE_TAG_W-1:0] tag, logic [SLICE_W-1:0] slice,
                                         logic valid);
    return {valid, 7'b0, slice, tag};
  endfunction

  // ==========================================================================
  // Read mux
  // ==========================================================================
  word_t shadow_word;
  word_t eye_word;

  always_comb begin
    shadow_word = '0;
    if (layer_hit) begin
      case (layer_field)
        LayerCtrl: shadow_word[0] = pending.layer[layer_idx].en;
        LayerBaseLo: shadow_word[31:5] = pending.layer[layer_idx].base[31:5];
        LayerBaseHi: shadow_word[7:0] = pending.layer[layer_idx].base[39:32];
        LayerStride: shadow_word[15:5] = pending.layer[layer_idx].stride[15:5];
        LayerPos: begin
          shadow_word[9:0]   = pending.layer[layer_idx].qx0;
          shadow_word[27:16] = pending.layer[layer_idx].y0;
        end
        LayerSize: begin
          shadow_word[9:0]   = pending.layer[layer_idx].qw;
          shadow_word[27:16] = pending.layer[layer_idx].h;
        end
        default: shadow_word = '0;
      endcase
    end
  end

  always_comb begin
    eye_word = '0;
    mapped   = 1'b1;
    case (word)
      OfsCommit:        eye_word[0] = commit;
      OfsPrefetch:      eye_word[PF_LEAD_W-1:0] = pending.pf_lead;
      OfsEbBaseLo:      eye_word[31:8] = pending.eb_base[31:8];
      OfsEbBaseHi:      eye_word[7:0] = pending.eb_base[39:32];
      OfsHdrBaseLo:     eye_word[31:5] = pending.hdr_base[31:5];
      OfsHdrBaseHi:     eye_word[7:0] = pending.hdr_base[39:32];
      OfsSrcSize: begin
        eye_word[12:0]  = pending.src_w;
        eye_word[28:16] = pending.src_h;
      end
      OfsBorderMode:    eye_word[0] = pending.border_mode;
      OfsBorderColor:   eye_word[29:0] = pending.border_color;
      OfsFallbackColor: eye_word[29:0] = pending.fallback_color;
      OfsMeshBaseLo:    eye_word[31:5] = pending.mesh_base[31:5];
      OfsMeshBaseHi:    eye_word[7:0] = pending.mesh_base[39:32];
      OfsMeshCtrl: begin
        eye_word[0]     = pending.mesh_en;
        eye_word[14:8]  = pending.cell_w;
        eye_word[22:16] = pending.cell_h;
      end
      OfsDither:        eye_word[1:0] = pending.dither;
      OfsPoseTag:       eye_word[15:0] = staging_tag;
      OfsPoseCommit:    eye_word = '0;
      OfsPoseCommitted: eye_word[15:0] = committed.tag;
      OfsPoseLatched0:  eye_word = latched_word(latched[0].tag, latched_slice[0], latched_valid[0]);
      OfsPoseLatched1:  eye_word = latched_word(latched[1].tag, latched_slice[1], latched_valid[1]);
      OfsIrqStatus:     eye_word[IRQ_W-1:0] = irq_status;
      OfsIrqEnable:     eye_word[IRQ_W-1:0] = irq_enable;
      OfsCntClear:      eye_word = '0;
      OfsDbgCtrl: begin
        eye_word[5:4] = dbg_target;
        eye_word[8]   = dbg_busy;
        eye_word[9]   = dbg_done;
        eye_word[10]  = dbg_err;
      end
      OfsDbgAddrLo:     eye_word = dbg_addr[31:0];
      OfsDbgAddrHi:     eye_word[7:0] = dbg_addr[39:32];
      default: begin
        if (layer_hit) begin
          eye_word = shadow_word;
        end else if (coef_hit) begin
          eye_word = staging[coef_idx];
        end else if (counter_hit) begin
          eye_word = cnt.value;
        end else if (dbg_data_hit) begin
          eye_word = dbg_data[32*dbg_data_idx+:32];
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  assign rdata = mapped ? eye_word : '0;

  // ==========================================================================
  // Write decode
  // ==========================================================================
  word_t merged;
  logic  write_bit0;

  assign merged     = merge(eye_word, wdata, wstrb);
  assign write_bit0 = wstrb[0] && wdata[0];

  function automatic logic hit(logic en, logic [11:0] at, logic [11:0] ofs);
    return en && (at == ofs);
  endfunction

  // ==========================================================================
  // Shadow set
  // ==========================================================================
  logic commit_set;
  logic swap;

  assign commit_set = hit(wr_en, word, OfsCommit) && write_bit0;

  // The swap tests commit as registered at the end of the last clock, and
  // a set in the swap cycle wins over the clear.
  assign swap = frame_start && commit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit <= 1'b0;
    end else if (commit_set) begin
      commit <= 1'b1;
    end else if (frame_start) begin
      commit <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending         <= '0;
      pending.pf_lead <= PF_LEAD_W'(PF_LEAD_DEFAULT);
    end else if (wr_en) begin
      case (word)
        OfsPrefetch:      pending.pf_lead <= merged[PF_LEAD_W-1:0];
        OfsEbBaseLo:      pending.eb_base[31:8] <= merged[31:8];
        OfsEbBaseHi:      pending.eb_base[39:32] <= merged[7:0];
        OfsHdrBaseLo:     pending.hdr_base[31:5] <= merged[31:5];
        OfsHdrBaseHi:     pending.hdr_base[39:32] <= merged[7:0];
        OfsSrcSize: begin
          pending.src_w <= merged[12:0];
          pending.src_h <= merged[28:16];
        end
        OfsBorderMode:    pending.border_mode <= merged[0];
        OfsBorderColor:   pending.border_color <= merged[29:0];
        OfsFallbackColor: pending.fallback_color <= merged[29:0];
        OfsMeshBaseLo:    pending.mesh_base[31:5] <= merged[31:5];
        OfsMeshBaseHi:    pending.mesh_base[39:32] <= merged[7:0];
        OfsMeshCtrl: begin
          pending.mesh_en <= merged[0];
          pending.cell_w  <= merged[14:8];
          pending.cell_h  <= merged[22:16];
        end
        OfsDither:        pending.dither <= dither_e'(merged[1:0]);
        default: begin
          if (layer_hit) begin
            case (layer_field)
              LayerCtrl: pending.layer[layer_idx].en <= merged[0];
              LayerBaseLo: pending.layer[layer_idx].base[31:5] <= merged[31:5];
              LayerBaseHi: pending.layer[layer_idx].base[39:32] <= merged[7:0];
              LayerStride: pending.layer[layer_idx].stride[15:5] <= merged[15:5];
              LayerPos: begin
                pending.layer[layer_idx].qx0 <= merged[9:0];
                pending.layer[layer_idx].y0  <= merged[27:16];
              end
              LayerSize: begin
                pending.layer[layer_idx].qw <= merged[9:0];
                pending.layer[layer_idx].h  <= merged[27:16];
              end
              default: ;
            endcase
          end
        end
      endcase
    end
  end

  // DITHER 3 is taken as 0 when the set becomes active.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active         <= '0;
      active.pf_lead <= PF_LEAD_W'(PF_LEAD_DEFAULT);
    end else if (swap) begin
      active        <= pending;
      active.dither <= (pending.dither == DITHER_RSVD) ? DITHER_10 : pending.dither;
    end
  end

  // ==========================================================================
  // Pose mailbox and slice latch
  // ==========================================================================
  logic  pose_commit;
  pose_t staged;

  assign pose_commit = hit(wr_en, word, OfsPoseCommit) && write_bit0;

  always_comb begin
    staged.tag = staging_tag;
    for (int k = 0; k < NUM_COEF; k++) begin
      staged.hom[(NUM_COEF-1-k)*COEF_W+:COEF_W] = staging[k];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < NUM_COEF; k++) begin
        staging[k] <= (k == 0 || k == 4 || k == 8) ? Unity : '0;
      end
      staging_tag <= '0;
    end else if (wr_en) begin
      if (coef_hit) begin
        staging[coef_idx] <= merged;
      end
      if (word == OfsPoseTag) begin
        staging_tag <= merged[POSE_TAG_W-1:0];
      end
    end
  end

  // The latch copies the committed pose as it stood at the start of the
  // latch cycle; a commit in that cycle lands after the copy.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      committed <= '{hom: '{a: Unity, e: Unity, i: Unity, default: '0}, tag: '0};
    end else if (pose_commit) begin
      committed <= staged;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      latched       <= '0;
      latched_slice <= '0;
      latched_valid <= '0;
    end else if (frame_start) begin
      latched_valid <= '0;
    end else if (slice_latch) begin
      latched[latch_slice[0]]       <= committed;
      latched_slice[latch_slice[0]] <= latch_slice;
      latched_valid[latch_slice[0]] <= 1'b1;
    end
  end

  // ==========================================================================
  // Interrupts
  // ==========================================================================
  logic [IRQ_W-1:0] irq_events;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_status_next;
  logic [IRQ_W-1:0] irq_enable_next;

  always_comb begin
    irq_events                  = cfg.evt;
    irq_events[IRQ_FRAME_START] = cfg.evt[IRQ_FRAME_START] || frame_start;
    irq_events[IRQ_SLICE_LATCH] = cfg.evt[IRQ_SLICE_LATCH] || slice_latch;
  end

  assign irq_clear = hit(wr_en, word, OfsIrqStatus) ? (wdata[IRQ_W-1:0] & {IRQ_W{wstrb[0]}}) : '0;
  assign irq_status_next = (irq_status & ~irq_clear) | irq_events;
  assign irq_enable_next = hit(wr_en, word, OfsIrqEnable) ? merged[IRQ_W-1:0] : irq_enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      irq        <= 1'b0;
    end else begin
      irq_status <= irq_status_next;
      irq_enable <= irq_enable_next;
      irq        <= |(irq_status_next & irq_enable_next);
    end
  end

  assign cnt.clear = hit(wr_en, word, OfsCntClear) && write_bit0;

  // ==========================================================================
  // Debug window
  // ==========================================================================
  logic dbg_start;

  assign dbg_start = hit(wr_en, word, OfsDbgCtrl) && write_bit0 && !dbg_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dbg_addr <= '0;
    end else if (wr_en) begin
      if (word == OfsDbgAddrLo) begin
        dbg_addr[31:0] <= merged;
      end
      if (word == OfsDbgAddrHi) begin
        dbg_addr[39:32] <= merged[7:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dbg_target     <= DBG_MEMORY;
      dbg_req_target <= DBG_MEMORY;
      dbg_req_addr   <= '0;
      dbg_busy       <= 1'b0;
      dbg_done       <= 1'b0;
      dbg_err        <= 1'b0;
      dbg_req        <= 1'b0;
      dbg_data       <= '0;
    end else begin
      if (hit(wr_en, word, OfsDbgCtrl)) begin
        dbg_target <= dbg_target_e'(merged[5:4]);
      end
      if (dbg_start) begin
        dbg_req_target <= dbg_target_e'(merged[5:4]);
        dbg_req_addr   <= dbg_addr;
        dbg_busy       <= 1'b1;
        dbg_done       <= 1'b0;
        dbg_err        <= 1'b0;
        dbg_req        <= 1'b1;
      end else begin
        if (dbg_req && dbg.req_ready) begin
          dbg_req <= 1'b0;
        end
        if (dbg_busy && dbg.rsp_valid) begin
          dbg_busy <= 1'b0;
          dbg_done <= 1'b1;
          dbg_err  <= dbg.rsp_err;
          dbg_data <= dbg.rsp_data;
        end
      end
    end
  end

  assign dbg.req_valid  = dbg_req;
  assign dbg.req_target = dbg_req_target;
  assign dbg.req_addr   = dbg_req_addr;

  // ==========================================================================
  // Eye outputs
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg.pose_commit <= 1'b0;
    end else begin
      cfg.pose_commit <= pose_commit;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg.frame_start <= 1'b0;
      cfg.frame_num   <= '0;
      cfg.slice_latch <= 1'b0;
      cfg.latch_slice <= '0;
    end else begin
      cfg.frame_start <= frame_start;
      cfg.slice_latch <= slice_latch;
      if (frame_start) begin
        cfg.frame_num <= frame_num;
      end
      if (slice_latch) begin
        cfg.latch_slice <= latch_slice;
      end
    end
  end

  assign cfg.cfg           = active;
  assign cfg.disp          = disp;
  assign cfg.enable        = enable;
  assign cfg.disp_in_reset = disp_in_reset;
  assign cfg.pose          = latched;
  assign cfg.pose_slice    = latched_slice;
  assign cfg.pose_valid    = latched_valid;
  assign cfg.pose_committed = committed;

endmodule
