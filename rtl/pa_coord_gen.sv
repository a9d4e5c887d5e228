// ============================================================================
// pa_coord_gen.sv : per-pixel source coordinates of one eye
// ============================================================================

// Only the mesh fields of cfg and the raster size of disp are used.
// verilator lint_off UNUSEDSIGNAL
module pa_coord_gen
  import pa_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
          pa_frame_if.coord       frame,
    input eye_cfg_t               cfg,
    input disp_cfg_t              disp,
    input pose_t            [1:0] pose,
          pa_mesh_if.coord        mesh,
          pa_quad_if.src          quad_out
);
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // Pipeline stages
  // ==========================================================================
  localparam int unsigned StageW = 4;
  localparam int unsigned StageNx = 6;
  localparam int unsigned RecipLat = 7;
  localparam int unsigned StageDiv = StageW + RecipLat;
  localparam int unsigned DivLat = 16;
  localparam int unsigned StageQ = StageDiv + DivLat;
  localparam int unsigned SplitLat = 6;
  localparam int unsigned StageSplit = StageQ + SplitLat;
  localparam int unsigned LaneLat = 4;
  localparam int unsigned StageLane = StageSplit - LaneLat;
  localparam int unsigned StageSum = StageSplit + 1;
  localparam int unsigned StageOut = StageSplit + 2;
  localparam int unsigned OutDepth = 48;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned NoMeshArea = 64;

  localparam logic signed [23:0] CoordLow = 24'(COORD_MIN);
  localparam logic signed [23:0] CoordHigh = 24'(COORD_LIMIT);

  typedef logic signed [48:0] w_t;
  typedef logic signed [56:0] nx_t;
  typedef logic signed [31:0] quot_t;
  typedef logic signed [28:0] hom_q_t;
  typedef logic signed [19:0] mesh_q_t;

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
  state_e        state;
  logic   [12:0] n_area;
  logic   [30:0] n_recip;
  logic          mesh_on;
  logic          walk_start;
  logic   [18:0] produced;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      n_area  <= 13'(NoMeshArea);
      mesh_on <= 1'b0;
    end else if (frame.flush) begin
      mesh_on <= cfg.mesh_en;
      n_area  <= cfg.mesh_en ? 13'(cfg.cell_w * cfg.cell_h) : 13'(NoMeshArea);
    end
  end

  // ==========================================================================
  // Issue
  // ==========================================================================
  ctl_t                   ctl         [0:StageOut];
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
  logic  [ OutCountW-1:0] out_count;
  logic  [           6:0] inflight;
  logic  [          18:0] needed;
  logic                   push;
  logic                   aborting;

  assign aborting    = frame.abort;
  assign line_end    = (qx == disp.hact - 1'b1);
  assign last_quad   = line_end && (line == disp.vact - 1'b1);
  assign slice_ready = SLICE_W'(line >> 5) < frame.slices_latched;
  assign needed      = {1'b0, line, 6'd0} + 19'(cell_col) + 19'd2;
  assign mesh_ready  = !mesh_on || (produced >= needed);
  assign credit      = (32'(out_count) + 32'(inflight)) < OutDepth;

  always_comb begin
    issue      = 1'b0;
    issue_kind = KIND_QUAD;
    if (!aborting) begin
      case (state)
        ST_SETUP: begin
          issue      = frame.run;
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
    end else if (frame.flush) begin
      state <= ST_SETUP;
    end else if (aborting) begin
      state <= ST_IDLE;
    end else begin
      case (state)
        ST_SETUP: begin
          if (issue) begin
            state <= ST_RECIP;
          end
        end
        ST_RECIP: begin
          if (ctl[StageQ].valid && ctl[StageQ].kind == KIND_RECIP) begin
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

  assign walk_start = (state == ST_RECIP) && mesh_on && ctl[StageQ].valid
      && (ctl[StageQ].kind == KIND_RECIP);

  // Raster position and the mesh cell of the next quad
  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush) begin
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

  assign frame.coord_slice = SLICE_W'(line >> 5);

  // ==========================================================================
  // Control pipeline
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush || aborting) begin
      for (int s = 0; s <= StageOut; s++) begin
        ctl[s].valid <= 1'b0;
      end
    end else begin
      ctl[0].valid <= issue;
      for (int s = 1; s <= StageOut; s++) begin
        ctl[s].valid <= ctl[s-1].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    ctl[0].kind  <= issue_kind;
    ctl[0].frame <= frame.frame;
    ctl[0].line  <= line;
    ctl[0].qx    <= qx;
    ctl[0].sof   <= (line == '0) && (qx == '0);
    ctl[0].eol   <= line_end;
    for (int s = 1; s <= StageOut; s++) begin
      ctl[s].kind  <= ctl[s-1].kind;
      ctl[s].frame <= ctl[s-1].frame;
      ctl[s].line  <= ctl[s-1].line;
      ctl[s].qx    <= ctl[s-1].qx;
      ctl[s].sof   <= ctl[s-1].sof;
      ctl[s].eol   <= ctl[s-1].eol;
    end
  end

  assign push = ctl[StageOut].valid && (ctl[StageOut].kind == KIND_QUAD);

  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush || aborting) begin
      inflight <= '0;
    end else begin
      inflight <= inflight + 7'(issue && issue_kind == KIND_QUAD) - 7'(push);
    end
  end

  // ==========================================================================
  // Homography
  // ==========================================================================
  homography_t                hom_0;
  logic        [ OUT_X_W-1:0] x0_0;
  logic        [ OUT_Y_W-1:0] y_0;
  w_t          [QUAD_PIX-1:0] w_4;
  nx_t         [QUAD_PIX-1:0] nx_6;
  nx_t         [QUAD_PIX-1:0] ny_6;

  // The first issue of a frame computes ceil(2^33 / N) through lane 0 of
  // the divider as floor(2^22 NX / W) with W = N 2^35 and
  // NX = (2^33 + N - 1) 2^13.
  always_ff @(posedge clk) begin
    hom_0 <= pose[line[5]].hom;
    x0_0  <= {qx, 2'b00};
    y_0   <= line;
  end

  pa_hom_eval u_hom (
      .clk(clk),
      .hom(hom_0),
      .x0 (x0_0),
      .y  (y_0),
      .n  (n_area),
      .w  (w_4),
      .nx (nx_6),
      .ny (ny_6)
  );

  w_t   [QUAD_PIX-1:0] w_sel;
  nx_t  [QUAD_PIX-1:0] nx_sel;
  logic [QUAD_PIX-1:0] low_w_4;

  always_comb begin
    w_sel  = w_4;
    nx_sel = nx_6;
    if (ctl[StageW].kind == KIND_RECIP) begin
      w_sel[0] = 49'({n_area, 35'd0});
    end
    if (ctl[StageNx].kind == KIND_RECIP) begin
      nx_sel[0] = 57'({(34'(1) << 33) + 34'(n_area) - 34'd1, 13'd0});
    end
    for (int k = 0; k < QUAD_PIX; k++) begin
      low_w_4[k] = w_sel[k] < $signed(49'(1) << W_MIN_LOG2);
    end
  end

  // ==========================================================================
  // Reciprocal and exact division
  // ==========================================================================
  logic  [QUAD_PIX-1:0][47:0] w_div;
  logic  [QUAD_PIX-1:0][ 5:0] exponent;
  logic  [QUAD_PIX-1:0][23:0] recip;
  nx_t   [QUAD_PIX-1:0]       nx_div;
  nx_t   [QUAD_PIX-1:0]       ny_div;
  quot_t [QUAD_PIX-1:0][ 1:0] quotient;
  logic  [QUAD_PIX-1:0][ 1:0] coarse;

  logic  [        47:0]       w_delay    [           QUAD_PIX] [        RecipLat];
  nx_t                        nx_delay   [           QUAD_PIX] [StageDiv-StageNx];
  nx_t                        ny_delay   [           QUAD_PIX] [StageDiv-StageNx];
  logic  [QUAD_PIX-1:0]       low_w_delay[StageW+1:StageSplit];

  always_ff @(posedge clk) begin
    low_w_delay[StageW+1] <= low_w_4;
    for (int s = StageW + 2; s <= StageSplit; s++) begin
      low_w_delay[s] <= low_w_delay[s-1];
    end
    for (int k = 0; k < QUAD_PIX; k++) begin
      w_delay[k][0]  <= w_sel[k][47:0];
      nx_delay[k][0] <= nx_sel[k];
      ny_delay[k][0] <= ny_6[k];
      for (int s = 1; s < RecipLat; s++) begin
        w_delay[k][s] <= w_delay[k][s-1];
      end
      for (int s = 1; s < StageDiv - StageNx; s++) begin
        nx_delay[k][s] <= nx_delay[k][s-1];
        ny_delay[k][s] <= ny_delay[k][s-1];
      end
    end
  end

  for (genvar k = 0; k < QUAD_PIX; k++) begin : g_lane
    pa_recip u_recip (
        .clk     (clk),
        .w       (w_sel[k][47:0]),
        .exponent(exponent[k]),
        .recip   (recip[k])
    );

    assign w_div[k]  = w_delay[k][RecipLat-1];
    assign nx_div[k] = nx_delay[k][StageDiv-StageNx-1];
    assign ny_div[k] = ny_delay[k][StageDiv-StageNx-1];

    pa_persp_div u_div_x (
        .clk     (clk),
        .nx      (nx_div[k]),
        .w       (w_div[k]),
        .exponent(exponent[k]),
        .recip   (recip[k]),
        .n       (n_area),
        .quotient(quotient[k][0]),
        .coarse  (coarse[k][0])
    );

    pa_persp_div u_div_y (
        .clk     (clk),
        .nx      (ny_div[k]),
        .w       (w_div[k]),
        .exponent(exponent[k]),
        .recip   (recip[k]),
        .n       (n_area),
        .quotient(quotient[k][1]),
        .coarse  (coarse[k][1])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      n_recip <= '0;
    end else if (ctl[StageQ].valid && ctl[StageQ].kind == KIND_RECIP) begin
      n_recip <= quotient[0][0][30:0];
    end
  end

  // ==========================================================================
  // Split by N
  // ==========================================================================
  hom_q_t [QUAD_PIX-1:0][1:0]       hom_q;
  logic   [QUAD_PIX-1:0][1:0][11:0] hom_r;
  logic   [QUAD_PIX-1:0][1:0]       coarse_delay[StageQ+1:StageSplit];

  always_ff @(posedge clk) begin
    coarse_delay[StageQ+1] <= coarse;
    for (int s = StageQ + 2; s <= StageSplit; s++) begin
      coarse_delay[s] <= coarse_delay[s-1];
    end
  end

  for (genvar k = 0; k < QUAD_PIX; k++) begin : g_split
    for (genvar axis = 0; axis < 2; axis++) begin : g_axis
      pa_nsplit #(
          .VALUE_W(32),
          .QUOT_W (29)
      ) u_split (
          .clk      (clk),
          .value    (quotient[k][axis]),
          .n        (n_area),
          .n_recip  (n_recip),
          .quotient (hom_q[k][axis]),
          .remainder(hom_r[k][axis])
      );
    end
  end

  // ==========================================================================
  // Mesh walk
  // ==========================================================================
  // The record valid flags are read only by the bound checker.
  // verilator lint_off UNUSEDSIGNAL
  logic                               step_valid;
  logic    [         5:0][29:0]       step_data;
  logic                               step_pop;
  logic                               start_valid;
  // verilator lint_on UNUSEDSIGNAL
  logic    [         5:0][29:0]       start_data;
  logic                               start_pop;
  mesh_q_t [QUAD_PIX-1:0][ 5:0]       mesh_q;
  logic    [QUAD_PIX-1:0][ 5:0][11:0] mesh_r;
  logic                               lane_valid;

  pa_mesh_walk u_walk (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (frame.flush || aborting),
      .start      (walk_start),
      .cell_w     (cfg.cell_w),
      .cell_h     (cfg.cell_h),
      .lines      (disp.vact),
      .n          (n_area),
      .n_recip    (n_recip),
      .mesh       (mesh),
      .step_valid (step_valid),
      .step_data  (step_data),
      .step_pop   (step_pop),
      .start_valid(start_valid),
      .start_data (start_data),
      .start_pop  (start_pop),
      .produced   (produced)
  );

  assign lane_valid = ctl[StageLane].valid && (ctl[StageLane].kind != KIND_RECIP);

  pa_mesh_lane u_lane (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (frame.flush || aborting),
      .mesh_en   (mesh_on),
      .cell_w    (cfg.cell_w),
      .n         (n_area),
      .valid     (lane_valid),
      .prologue  (ctl[StageLane].kind == KIND_PROLOGUE),
      .last      (ctl[StageLane].eol),
      .step_data (step_data),
      .step_pop  (step_pop),
      .start_data(start_data),
      .start_pop (start_pop),
      .mesh_q    (mesh_q),
      .mesh_r    (mesh_r)
  );

  // ==========================================================================
  // Sum, range check and output
  // ==========================================================================
  // The quotient sum and the remainder carry are registered apart from the
  // carry add and the range check, which do not fit one clock after them.
  typedef logic signed [23:0] coord_sum_t;

  coord_sum_t [QUAD_PIX-1:0][NUM_CH-1:0][1:0] sum_part;
  logic       [QUAD_PIX-1:0][NUM_CH-1:0][1:0] sum_carry;
  logic       [QUAD_PIX-1:0]                  sum_outside;

  always_ff @(posedge clk) begin
    for (int k = 0; k < QUAD_PIX; k++) begin
      sum_outside[k] <= low_w_delay[StageSplit][k] || (|coarse_delay[StageSplit][k]);
      for (int c = 0; c < NUM_CH; c++) begin
        for (int axis = 0; axis < 2; axis++) begin
          logic [12:0] rem_sum;
          rem_sum = {1'b0, hom_r[k][axis]} + {1'b0, mesh_r[k][2*c+axis]};
          sum_part[k][c][axis]  <= 24'(hom_q[k][axis]) + 24'(mesh_q[k][2*c+axis]);
          sum_carry[k][c][axis] <= rem_sum >= n_area;
        end
      end
    end
  end

  quad_coord_t quad_out_reg;

  always_ff @(posedge clk) begin
    quad_out_reg.frame <= ctl[StageSum].frame;
    quad_out_reg.line  <= ctl[StageSum].line;
    quad_out_reg.qx    <= ctl[StageSum].qx;
    quad_out_reg.sof   <= ctl[StageSum].sof;
    quad_out_reg.eol   <= ctl[StageSum].eol;
    for (int k = 0; k < QUAD_PIX; k++) begin
      logic outside;
      outside = sum_outside[k];
      for (int c = 0; c < NUM_CH; c++) begin
        for (int axis = 0; axis < 2; axis++) begin
          coord_sum_t s;
          s = sum_part[k][c][axis] + 24'(sum_carry[k][c][axis]);
          if (s < CoordLow || s >= CoordHigh) begin
            outside = 1'b1;
          end
          if (axis == 0) begin
            quad_out_reg.coord[k][c].u <= COORD_W'(s);
          end else begin
            quad_out_reg.coord[k][c].v <= COORD_W'(s);
          end
        end
      end
      quad_out_reg.oor[k] <= outside;
    end
  end

  logic out_valid;

  // The issue credit keeps the FIFO from filling, so in_ready is not used.
  // verilator lint_off PINCONNECTEMPTY
  pa_fifo #(
      .DEPTH(OutDepth),
      .WIDTH($bits(quad_coord_t))
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (frame.flush || aborting),
      .in_valid (push),
      .in_ready (),
      .in_data  (quad_out_reg),
      .out_valid(out_valid),
      .out_ready(quad_out.ready && !aborting),
      .out_data (quad_out.data),
      .count    (out_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign quad_out.valid = out_valid && !aborting;

  // ==========================================================================
  // Frame done
  // ==========================================================================
  logic done;

  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush) begin
      done <= 1'b0;
    end else if (quad_out.valid && quad_out.ready && quad_out.data.eol
                 && quad_out.data.line == disp.vact - 1'b1) begin
      done <= 1'b1;
    end
  end

  assign frame.coord_done = done;

endmodule
