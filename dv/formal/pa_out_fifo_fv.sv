// ============================================================================
// pa_out_fifo_fv.sv : formal harness for the output FIFO
// ============================================================================

module pa_out_fifo_fv
  import pa_pkg::*;
#(
    parameter int unsigned DEPTH     = 4,
    parameter int unsigned RESET_LEN = 4,
    parameter bit          RESETS    = 1'b1,
    parameter int unsigned FRAME_MIN = 1,
    parameter bit          WRAP      = 1'b0,
    parameter int unsigned EPOCH_W   = FRAME_NUM_W + 1
) (
    input logic gclk,
    input logic core_tick,
    input logic disp_tick,
    input logic core_reset_req,
    input logic disp_reset_req,
    input logic in_valid,
    input logic [FRAME_NUM_W-1:0] in_frame,
    input logic in_sof,
    input logic abort_req,
    input logic eye_en,
    input logic cfg_load,
    input rgb_t fallback_color,
    input logic disp_go,
    input logic disp_start_req,
    input logic disp_active_req
);

  typedef logic [EPOCH_W-1:0] epoch_t;

  // ==========================================================================
  // Clocks
  // ==========================================================================
  // Both clocks are gated from one formal clock, and the flow turns the gates
  // into enables.
  logic core_gate;
  logic disp_gate;
  logic clk_core;
  logic clk_disp;

  always_latch begin
    if (!gclk) begin
      core_gate = core_tick;
      disp_gate = disp_tick;
    end
  end

  assign clk_core = gclk & core_gate;
  assign clk_disp = gclk & disp_gate;

  // With WRAP, the core clock is the faster one, so a core clock falls
  // between any two display clocks.
  logic disp_alone = 1'b0;

  always_ff @(posedge gclk) begin
    if (core_tick) begin
      disp_alone <= 1'b0;
    end else if (disp_tick) begin
      disp_alone <= 1'b1;
    end
  end

  always_comb begin
    if (WRAP) begin
      assume (!(disp_tick && !core_tick && disp_alone));
    end
  end

  // ==========================================================================
  // Resets
  // ==========================================================================
  // Each reset is held for at least RESET_LEN clocks of both domains, and
  // both are held at the start. Without RESETS, only the start reset is
  // applied.
  typedef logic [$clog2(RESET_LEN+1)-1:0] reset_len_t;

  logic       rst_core_n = 1'b0;
  logic       rst_disp_n = 1'b0;
  reset_len_t core_reset_own = '0;
  reset_len_t core_reset_far = '0;
  reset_len_t disp_reset_own = '0;
  reset_len_t disp_reset_far = '0;

  always_ff @(posedge clk_core) begin
    rst_core_n <= !(RESETS && core_reset_req) &&
                  (rst_core_n || (core_reset_own == RESET_LEN && core_reset_far == RESET_LEN));
  end

  always_ff @(posedge clk_disp) begin
    rst_disp_n <= !(RESETS && disp_reset_req) &&
                  (rst_disp_n || (disp_reset_own == RESET_LEN && disp_reset_far == RESET_LEN));
  end

  always_ff @(posedge gclk) begin
    if (rst_core_n) begin
      core_reset_own <= '0;
      core_reset_far <= '0;
    end else begin
      if (core_tick && core_reset_own != RESET_LEN) begin
        core_reset_own <= core_reset_own + 1'b1;
      end
      if (disp_tick && core_reset_far != RESET_LEN) begin
        core_reset_far <= core_reset_far + 1'b1;
      end
    end
    if (rst_disp_n) begin
      disp_reset_own <= '0;
      disp_reset_far <= '0;
    end else begin
      if (disp_tick && disp_reset_own != RESET_LEN) begin
        disp_reset_own <= disp_reset_own + 1'b1;
      end
      if (core_tick && disp_reset_far != RESET_LEN) begin
        disp_reset_far <= disp_reset_far + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Display timing
  // ==========================================================================
  // The timing may stop at any clock, and it restarts with a frame start.
  // Every frame, one cut short by a stop included, lasts at least FRAME_MIN
  // display clocks from its start to the next. The frame number is the low
  // part of an epoch that never goes back, so a display reset moves it on
  // to the next wrap boundary rather than to an older frame.
  localparam int unsigned GapW = $clog2(FRAME_MIN + 1);

  typedef logic [GapW-1:0] gap_t;

  pa_disp_if disp ();

  epoch_t epoch;
  gap_t   since_start = gap_t'(FRAME_MIN);
  logic   start_ok;
  logic   go_now;
  logic   sof_due;
  logic   start_now;
  logic   active_now;

  assign start_ok   = since_start == gap_t'(FRAME_MIN);
  assign go_now     = disp_go && (disp.running || start_ok);
  assign start_now  = go_now && (!disp.running || (disp_start_req && start_ok));
  assign active_now = go_now && !start_now && disp_active_req;

  always_ff @(posedge clk_disp) begin
    if (!rst_disp_n) begin
      disp.running     <= 1'b0;
      disp.frame_start <= 1'b0;
      disp.active      <= 1'b0;
      disp.sof         <= 1'b0;
      epoch            <= epoch | epoch_t'({FRAME_NUM_W{1'b1}});
      sof_due          <= 1'b0;
    end else begin
      disp.running     <= go_now;
      disp.frame_start <= start_now;
      disp.active      <= active_now;
      disp.sof         <= active_now && sof_due;
      if (start_now) begin
        epoch   <= epoch + 1'b1;
        sof_due <= 1'b1;
      end else if (active_now) begin
        sof_due <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_disp) begin
    if (start_now && rst_disp_n) begin
      since_start <= gap_t'(1);
    end else if (!start_ok) begin
      since_start <= since_start + 1'b1;
    end
  end

  assign disp.frame_num = epoch[FRAME_NUM_W-1:0];
  assign disp.sol       = 1'b0;
  assign disp.eol       = 1'b0;

  // ==========================================================================
  // Producer
  // ==========================================================================
  // A quad names the latest frame that carried its number, and its epoch
  // rides in the pixel bits, so the harness names a shown quad exactly,
  // whatever path it took. With WRAP, a quad belongs to the current frame
  // or, late, to the one before it, as the frame controller writes them.
  pa_out_if in ();
  pa_frame_if frame ();

  logic   [FRAME_NUM_W-1:0] in_age;
  epoch_t                   in_epoch;

  assign in_age            = disp.frame_num - in_frame;
  assign in_epoch          = epoch - epoch_t'(in_age);
  assign in.valid          = in_valid;
  assign in.data.frame     = in_frame;
  assign in.data.sof       = in_sof;
  assign in.data.eol       = 1'b0;
  assign in.data.pix       = (QUAD_PIX * PIX_W)'(in_epoch);
  assign frame.flush       = 1'b0;
  assign frame.run         = 1'b0;
  assign frame.abort       = abort_req;
  assign frame.frame       = '0;
  assign frame.rd_busy     = 1'b0;
  assign frame.coord_slice = '0;
  assign frame.coord_done  = 1'b0;

  // ==========================================================================
  // Unit
  // ==========================================================================
  pa_stream_if stream ();

  logic line_done;
  logic underflow;
  logic cnt_substituted;

  pa_out_fifo #(
      .DEPTH(DEPTH)
  ) u_out_fifo (
      .clk_core       (clk_core),
      .rst_core_n     (rst_core_n),
      .clk_disp       (clk_disp),
      .rst_disp_n     (rst_disp_n),
      .in             (in),
      .frame          (frame),
      .eye_en         (eye_en),
      .cfg_load       (cfg_load),
      .fallback_color (fallback_color),
      .line_done      (line_done),
      .underflow      (underflow),
      .cnt_substituted(cnt_substituted),
      .disp           (disp),
      .stream         (stream)
  );

  // ==========================================================================
  // Shown epoch
  // ==========================================================================
  // With WRAP, a shown quad carries the epoch of the current frame, so no
  // quad whose 2-bit number has come round is shown.
  epoch_t head_epoch;

  assign head_epoch = epoch_t'(u_out_fifo.head.pix);

  always_comb begin
    if (WRAP) begin
      assume (!in_valid || in_age <= 2'd1);
      if (rst_core_n && rst_disp_n && u_out_fifo.take_head) begin
        a_shown_of_current_epoch : assert (head_epoch == epoch);
      end
    end
  end

  // ==========================================================================
  // Reach
  // ==========================================================================
  // A quad is shown after the display side has given up a failed frame and
  // come back at the next frame start, after a reset of each domain, after
  // the timing has stopped and restarted and after the eye has been off for
  // a frame.
  logic resynced = 1'b0;
  logic core_reset_seen = 1'b0;
  logic disp_reset_seen = 1'b0;
  logic core_was_running = 1'b0;
  logic disp_was_running = 1'b0;
  logic timing_was_running = 1'b0;
  logic restarted = 1'b0;
  logic eye_was_off = 1'b0;

  always_ff @(posedge clk_disp) begin
    if (u_out_fifo.failed) begin
      resynced <= disp.frame_start;
    end
    if (disp.frame_start && !u_out_fifo.idle && !u_out_fifo.eye_en_disp) begin
      eye_was_off <= 1'b1;
    end
    if (timing_was_running && rst_disp_n && !disp.running) begin
      restarted <= 1'b1;
    end
  end

  always_ff @(posedge gclk) begin
    core_was_running <= core_was_running || rst_core_n;
    disp_was_running <= disp_was_running || rst_disp_n;
    timing_was_running <= timing_was_running || (rst_disp_n && disp.running);
    core_reset_seen <= core_reset_seen || (core_was_running && !rst_core_n);
    disp_reset_seen <= disp_reset_seen || (disp_was_running && !rst_disp_n);
  end

  always_comb begin
    c_shown_after_resync : cover (resynced && u_out_fifo.take_head);
    c_shown_after_core_reset : cover (core_reset_seen && u_out_fifo.take_head);
    c_shown_after_disp_reset : cover (disp_reset_seen && u_out_fifo.take_head);
    c_shown_after_restart : cover (restarted && u_out_fifo.take_head);
    c_shown_after_eye_off : cover (eye_was_off && u_out_fifo.take_head);
  end

endmodule
