// ============================================================================
// pa_coord_ctl.sv : issue and control pipeline of the coordinate generator
// ============================================================================

module pa_coord_ctl
  import pa_pkg::*;
#(
    parameter int unsigned STAGE_W    = 4,
    parameter int unsigned STAGE_NX   = 6,
    parameter int unsigned STAGE_Q    = 27,
    parameter int unsigned STAGE_LANE = 29,
    parameter int unsigned STAGE_SUM  = 34,
    parameter int unsigned STAGE_OUT  = 35,
    parameter int unsigned OUT_DEPTH  = 48
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  flush,
    input  logic                                  run,
    input  logic                                  abort,
    input  logic        [        FRAME_NUM_W-1:0] frame_num,
    input  logic        [            SLICE_W-1:0] slices_latched,
    output logic        [            SLICE_W-1:0] coord_slice,
    // Only the mesh fields of cfg and the active size of disp are read
    // verilator lint_off UNUSEDSIGNAL
    input  eye_cfg_t                              cfg,
    input  disp_cfg_t                             disp,
    // verilator lint_on UNUSEDSIGNAL
    input  pose_t       [                    1:0] pose,
    input  logic        [                   18:0] produced,
    input  logic        [$clog2(OUT_DEPTH+1)-1:0] out_count,
    input  logic        [                   30:0] lane0_quotient,
    output logic        [                   12:0] n_area,
    output logic        [                   30:0] n_recip,
    output logic                                  mesh_on,
    output logic                                  walk_start,
    output homography_t                           hom,
    output logic        [            OUT_X_W-1:0] x0,
    output logic        [            OUT_Y_W-1:0] y,
    output logic                                  recip_w,
    output logic                                  recip_nx,
    output logic                                  lane_valid,
    output logic                                  lane_prologue,
    output logic                                  lane_last,
    output logic        [        FRAME_NUM_W-1:0] sum_frame,
    output logic        [            OUT_Y_W-1:0] sum_line,
    output logic        [           OUT_QX_W-1:0] sum_qx,
    output logic                                  sum_sof,
    output logic                                  sum_eol,
    output logic                                  push,
    output logic        [                    6:0] inflight
);

  localparam int unsigned NoMeshArea = 64;

  typedef enum logic [1:0] {
    KIND_QUAD     = 2'd0,
    KIND_RECIP    = 2'd1,
    KIND_PROLOGUE = 2'd2
  } kind_e;

  typedef struct packed {
    logic                   valid;
    kind_e                  kind;
    logic [FRAME_NUM_W-1:0] frame;
    logic [OUT_Y_W-1:0]     line;
    logic [OUT_QX_W-1:0]    qx;
    logic                   sof;
    logic                   eol;
  } ctl_t;

  typedef enum logic [2:0] {
    ST_IDLE     = 3'd0,
    ST_SETUP    = 3'd1,
    ST_RECIP    = 3'd2,
    ST_PROLOGUE = 3'd3,
    ST_RUN      = 3'd4,
    ST_DONE     = 3'd5
  } state_e;

  // ==========================================================================
  // Frame constants
  // ==========================================================================
  state_e state;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      n_area  <= 13'(NoMeshArea);
      mesh_on <= 1'b0;
    end else if (flush) begin
      mesh_on <= cfg.mesh_en;
      n_area  <= cfg.mesh_en ? 13'(cfg.cell_w * cfg.cell_h) : 13'(NoMeshArea);
    end
  end

  // ==========================================================================
  // Issue
  // ==========================================================================
  ctl_t                   ctl         [0:STAGE_OUT];
  logic                   issue;
  kind_e                  issue_kind;
  logic  [   OUT_Y_W-1:0] line;
  logic  [  OUT_QX_W-1:0] qx;
  logic  [    CELL_W-1:0] u_pos;
  logic  [MESH_IDX_W-1:0] cell_col;
  logic                   last_quad;
  logic                   line_end;
  logic                   slice_ready;
  logic                   mesh_ready;
  logic                   credit;
  logic  [          18:0] needed;
  logic                   recip_done;

  assign line_end    = (qx == disp.hact - 1'b1);
  assign last_quad   = line_end && (line == disp.vact - 1'b1);
  assign slice_ready = SLICE_W'(line >> 5) < slices_latched;
  assign needed      = {1'b0, line, 6'd0} + 19'(cell_col) + 19'd2;
  assign mesh_ready  = !mesh_on || (produced >= needed);
  assign credit      = (32'(out_count) + 32'(inflight)) < OUT_DEPTH;
  assign recip_done  = ctl[STAGE_Q].valid && ctl[STAGE_Q].kind == KIND_RECIP;

  always_comb begin
    issue      = 1'b0;
    issue_kind = KIND_QUAD;
    if (!abort) begin
      case (state)
        ST_SETUP: begin
          issue      = run;
          issue_kind = KIND_RECIP;
        end
        ST_PROLOGUE: begin
          issue      = produced != '0;
          issue_kind = KIND_PROLOGUE;
        end
        ST_RUN: begin
          issue = slice_ready && mesh_ready && credit;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
    end else if (flush) begin
      state <= ST_SETUP;
    end else if (abort) begin
      state <= ST_IDLE;
    end else begin
      case (state)
        ST_SETUP: begin
          if (issue) begin
            state <= ST_RECIP;
          end
        end
        ST_RECIP: begin
          if (recip_done) begin
            state <= mesh_on ? ST_PROLOGUE : ST_RUN;
          end
        end
        ST_PROLOGUE: begin
          if (issue) begin
            state <= ST_RUN;
          end
        end
        ST_RUN: begin
          if (issue && last_quad) begin
            state <= ST_DONE;
          end
        end
        default: ;
      endcase
    end
  end

  assign walk_start = (state == ST_RECIP) && mesh_on && recip_done;

  // Raster position and the mesh cell of the next quad
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      line     <= '0;
      qx       <= '0;
      u_pos    <= '0;
      cell_col <= '0;
    end else if (issue && issue_kind == KIND_QUAD) begin
      if (line_end) begin
        line     <= line + 1'b1;
        qx       <= '0;
        u_pos    <= '0;
        cell_col <= '0;
      end else begin
        qx <= qx + 1'b1;
        if ({1'b0, u_pos} + (CELL_W + 1)'(4) >= {1'b0, cfg.cell_w}) begin
          u_pos    <= CELL_W'({1'b0, u_pos} + (CELL_W + 1)'(4) - {1'b0, cfg.cell_w});
          cell_col <= cell_col + 1'b1;
        end else begin
          u_pos <= u_pos + CELL_W'(4);
        end
      end
    end
  end

  assign coord_slice = SLICE_W'(line >> 5);

  // ==========================================================================
  // Control pipeline
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n || flush || abort) begin
      for (int s = 0; s <= STAGE_OUT; s++) begin
        ctl[s].valid <= 1'b0;
      end
    end else begin
      ctl[0].valid <= issue;
      for (int s = 1; s <= STAGE_OUT; s++) begin
        ctl[s].valid <= ctl[s-1].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    ctl[0].kind  <= issue_kind;
    ctl[0].frame <= frame_num;
    ctl[0].line  <= line;
    ctl[0].qx    <= qx;
    ctl[0].sof   <= (line == '0) && (qx == '0);
    ctl[0].eol   <= line_end;
    for (int s = 1; s <= STAGE_OUT; s++) begin
      ctl[s].kind  <= ctl[s-1].kind;
      ctl[s].frame <= ctl[s-1].frame;
      ctl[s].line  <= ctl[s-1].line;
      ctl[s].qx    <= ctl[s-1].qx;
      ctl[s].sof   <= ctl[s-1].sof;
      ctl[s].eol   <= ctl[s-1].eol;
    end
  end

  assign push = ctl[STAGE_OUT].valid && (ctl[STAGE_OUT].kind == KIND_QUAD);

  always_ff @(posedge clk) begin
    if (!rst_n || flush || abort) begin
      inflight <= '0;
    end else begin
      inflight <= inflight + 7'(issue && issue_kind == KIND_QUAD) - 7'(push);
    end
  end

  // ==========================================================================
  // Stage taps
  // ==========================================================================
  assign recip_w       = ctl[STAGE_W].kind == KIND_RECIP;
  assign recip_nx      = ctl[STAGE_NX].kind == KIND_RECIP;
  assign lane_valid    = ctl[STAGE_LANE].valid && (ctl[STAGE_LANE].kind != KIND_RECIP);
  assign lane_prologue = ctl[STAGE_LANE].kind == KIND_PROLOGUE;
  assign lane_last     = ctl[STAGE_LANE].eol;
  assign sum_frame     = ctl[STAGE_SUM].frame;
  assign sum_line      = ctl[STAGE_SUM].line;
  assign sum_qx        = ctl[STAGE_SUM].qx;
  assign sum_sof       = ctl[STAGE_SUM].sof;
  assign sum_eol       = ctl[STAGE_SUM].eol;

  // ==========================================================================
  // Homography operands and the reciprocal of N
  // ==========================================================================
  always_ff @(posedge clk) begin
    hom <= pose[line[5]].hom;
    x0  <= {qx, 2'b00};
    y   <= line;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      n_recip <= '0;
    end else if (recip_done) begin
      n_recip <= lane0_quotient;
    end
  end

endmodule
