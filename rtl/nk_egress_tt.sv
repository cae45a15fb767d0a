// ============================================================================
// nk_egress_tt.sv : timed frame staging, checks and launch
// ============================================================================

module nk_egress_tt
  import nk_pkg::*;
  import nk_queue_pkg::*;
#(
    parameter int PORT_ID      = 0,
    parameter bit GMII         = 1'b0,
    parameter bit EN_RESIDENCE = 1'b1,
    parameter int T_FIX_PS     = 0,
    parameter int T_FIX_NS     = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // Only this port's settings and the ingress cable delays are read
    input nk_cfg_t  i_cfg,
    input nk_time_t i_now,
    input nk_time_t i_now_mono,
    // verilator lint_on UNUSEDSIGNAL
    input logic     i_step_valid,
    input logic     i_step_back,
    input logic     i_link_up,
    input logic     i_tt_active,
    input logic     i_tt_settled,

    // Taken TT windows
    input  logic    i_win_valid,
    input  logic    i_take_near,
    // verilator lint_off UNUSEDSIGNAL
    input  nk_win_t i_win,
    // verilator lint_on UNUSEDSIGNAL
    output logic    o_job_room,

    // Generated sync frames
    input  logic         i_gen_valid,
    input  nk_sync_gen_t i_gen,
    output logic         o_gen_ready,

    // Forwarded sync frames chosen by the egress
    input  logic      i_sync_valid,
    input  nk_qhead_t i_sync,
    output logic      o_sync_ready,

    // TT queue table, while the sweep is idle
    input  logic       i_sweep_idle,
    output logic       o_busy,
    output logic       o_tt_req_valid,
    output nk_tt_req_t o_tt_req,
    input  logic       i_tt_req_ready,
    input  logic       i_tt_rsp_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  nk_tt_rsp_t i_tt_rsp,
    // verilator lint_on UNUSEDSIGNAL

    // Buffer reads and releases
    output logic                        o_rd_req_valid,
    output nk_rd_req_t                  o_rd_req,
    input  logic                        i_rd_req_ready,
    input  logic                        i_rd_rsp_valid,
    input  logic                        i_rd_rsp_timed,
    input  nk_rd_rsp_t                  i_rd_rsp,
    output logic                        o_rel_valid,
    output logic       [CELL_IDX_W-1:0] o_rel_head,
    output logic                        o_rel_drain,
    output logic                        o_rel_long,
    input  logic                        i_rel_ready,

    // Timed stream
    output logic     o_ttx_valid,
    output nk_word_t o_ttx_word,
    input  logic     i_ttx_ready,
    output logic     o_ttx_launch,
    output logic     o_staged,

    // Wire-free instant of a placed frame, the next launch and the end of a
    // launched frame
    output logic        o_placed_valid,
    output logic [31:0] o_placed_launch,
    output logic [17:0] o_placed_wm,
    output logic        o_next_valid,
    output logic [31:0] o_next_launch,
    output logic        o_launched_valid,
    output logic [31:0] o_launched_end,

    // Events
    output logic            o_ecc_abort,
    output logic            o_abort_eof,
    output logic            o_stale,
    output logic [VL_W-1:0] o_stale_vl
);

  localparam int JOB_DEPTH = 4;
  localparam int LAUNCH_DEPTH = 8;
  localparam int GEN_BYTES = MIN_FRAME_BYTES - FCS_BYTES;
  localparam int BYTE_PS = GMII ? 8000 : 800;
  // SFD out after the launch instant, in 2^-16 ns
  localparam longint SFD_OFFSET_TS = ((longint'(T_FIX_PS) + 7 * longint'(BYTE_PS)) * 65536) / 1000;
  // A generated frame carries its SFD instant, so it is launched this much earlier
  localparam int GEN_LEAD_NS = (T_FIX_PS + 7 * BYTE_PS + 500) / 1000;
  localparam int TS_LOW_W = 64;

  typedef enum logic [1:0] {
    JOB_TT   = 2'd0,
    JOB_GEN  = 2'd1,
    JOB_SYNC = 2'd2
  } job_kind_e;

  typedef struct packed {
    job_kind_e             kind;
    logic [TIME_NS_W-1:0]  launch;
    logic [31:0]           win_len;
    logic [31:0]           cycle_len;
    logic [VL_W-1:0]       vl;
    logic [CELL_IDX_W-1:0] head;
    logic [LEN_W-1:0]      len;
    nk_sync_type_e         ftype;
    logic [15:0]           cycle;
    logic [7:0]            membership;
    logic [47:0]           sa;
  } job_t;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_START,
    ST_PEEK,
    ST_PEEK_WAIT,
    ST_CHECK,
    ST_POP,
    ST_POP_WAIT,
    ST_SIZE,
    ST_LONG,
    ST_FETCH,
    ST_WAIT_SOF,
    ST_WAIT_EOF,
    ST_GEN0,
    ST_GEN1,
    ST_DRAIN
  } state_e;

  // Only the sign of b - a is needed. Its high half is formed for both
  // borrows and picked by the borrow of the low half (carry select), because
  // the adders are ripple carry.
  function automatic logic later(input logic [31:0] a, input logic [31:0] b);
    // verilator lint_off UNUSEDSIGNAL
    logic [16:0] low;
    logic [15:0] high_plain;
    logic [15:0] high_borrow;
    // verilator lint_on UNUSEDSIGNAL
    low         = {1'b0, b[15:0]} - {1'b0, a[15:0]};
    high_plain  = b[31:16] - a[31:16];
    high_borrow = b[31:16] + ~a[31:16];
    return (low[16] && high_borrow[15]) || (!low[16] && high_plain[15]);
  endfunction

  // ==========================================================================
  // Link and time
  // ==========================================================================

  logic                link_up_r;
  logic                tt_active;
  logic [        31:0] now_r;
  logic [TS_LOW_W-1:0] local_minus_mono_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_up_r <= 1'b0;
    end else begin
      link_up_r <= i_link_up;
    end
  end

  assign tt_active = i_tt_active && i_tt_settled;

  // Local time minus the monotonic count changes only by slew and step, so
  // its registered value is used for the residence time. It is taken in two
  // 32-bit halves.
  logic [TS_LOW_W-1:0] local_ts_r;
  logic [TS_LOW_W-1:0] mono_ts_r;
  logic [        32:0] lmm_low_r;
  logic [        31:0] lmm_local_high_r;
  logic [        31:0] lmm_mono_high_r;

  always_ff @(posedge i_clk) begin
    now_r <= i_now.ns[31:0];
    local_ts_r <= {i_now.ns[47:0], i_now.frac[31:16]};
    mono_ts_r <= {i_now_mono.ns[47:0], i_now_mono.frac[31:16]};
    lmm_low_r <= {1'b0, local_ts_r[31:0]} - {1'b0, mono_ts_r[31:0]};
    lmm_local_high_r <= local_ts_r[63:32];
    lmm_mono_high_r <= mono_ts_r[63:32];
    local_minus_mono_r <= {
      lmm_local_high_r - lmm_mono_high_r - 32'(lmm_low_r[32]), lmm_low_r[31:0]
    };
  end

  // ==========================================================================
  // Jobs
  // ==========================================================================

  logic job_push;
  job_t job_in;
  logic job_room;
  logic job_valid;
  job_t job_head;
  logic job_pop;
  logic gen_due_r;

  // Windows first, then generated frames, then forwarded ones
  assign o_job_room   = job_room;
  // A window that may be taken this cycle holds the others off, judged from
  // registers only
  assign o_gen_ready  = i_gen_valid && (!link_up_r || (job_room && gen_due_r && !i_take_near));
  assign o_sync_ready = i_sync_valid && job_room && !i_take_near && !(i_gen_valid && gen_due_r);

  // The launch and take instants of a generated frame are registered, and
  // used once the frame has been offered unchanged for a cycle
  logic [TIME_NS_W-1:0] gen_launch;
  logic [         32:0] gen_low_r;
  logic [         31:0] gen_high_r;
  logic [         31:0] gen_take_r;
  logic                 gen_seen_r;
  logic [         32:0] sync_low_r;
  logic [         31:0] sync_high_r;
  logic [TIME_NS_W-1:0] sync_launch;

  always_ff @(posedge i_clk) begin
    gen_low_r   <= {1'b0, i_gen.launch[31:0]} - 33'(GEN_LEAD_NS);
    gen_high_r  <= i_gen.launch[63:32];
    gen_take_r  <= i_gen.launch[31:0] - 32'(GEN_LEAD_NS + L_TT_NS);
    sync_low_r  <= {1'b0, i_now.ns[31:0]} + 33'(L_TT_NS);
    sync_high_r <= i_now.ns[63:32];
  end

  assign gen_launch  = {gen_high_r - 32'(gen_low_r[32]), gen_low_r[31:0]};
  assign sync_launch = {sync_high_r + 32'(sync_low_r[32]), sync_low_r[31:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_seen_r <= 1'b0;
      gen_due_r  <= 1'b0;
    end else begin
      gen_seen_r <= i_gen_valid && !o_gen_ready;
      gen_due_r  <= i_gen_valid && gen_seen_r && !o_gen_ready && !later(gen_take_r, now_r);
    end
  end

  always_comb begin
    job_in = '{
        kind: JOB_TT,
        launch: i_win.start,
        win_len: i_win.len,
        cycle_len: i_win.cycle_len,
        vl: i_win.vl,
        head: '0,
        len: '0,
        ftype: i_gen.ftype,
        cycle: i_gen.cycle,
        membership: i_gen.membership,
        sa: i_gen.sa
    };
    job_push = 1'b0;
    if (i_win_valid) begin
      job_push = link_up_r && tt_active;
    end else if (i_gen_valid && gen_due_r) begin
      job_push    = o_gen_ready && link_up_r;
      job_in.kind = JOB_GEN;
      job_in.launch = gen_launch;
      job_in.vl = i_gen.vl;
      job_in.len = LEN_W'(GEN_BYTES);
    end else begin
      job_push      = o_sync_ready;
      job_in.kind   = JOB_SYNC;
      job_in.launch = sync_launch;
      job_in.head   = i_sync.head;
      job_in.len    = i_sync.len;
    end
  end

  nk_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(job_push),
      .i_wr_data (job_in),
      .o_wr_ready(job_room),
      .o_rd_valid(job_valid),
      .o_rd_data (job_head),
      .i_rd_ready(job_pop),
      // verilator lint_off PINCONNECTEMPTY
      .o_count   ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // ==========================================================================
  // Staging
  // ==========================================================================

  logic      [$clog2(LAUNCH_DEPTH+1)-1:0] launch_count;
  logic                                   launch_room_job;
  state_e                                 state_r;
  job_t                                   job_r;
  logic      [             TIME_NS_W-1:0] stale_limit_r;
  logic      [              TS_LOW_W-1:0] sfd_base_r;
  logic      [            CELL_IDX_W-1:0] head_r;
  logic      [                 LEN_W-1:0] len_r;
  logic                                   old_r;
  logic      [                      17:0] frame_wm;
  logic      [                      17:0] placed_wm;
  logic      [                 LEN_W-1:0] len_nxt;
  logic      [                      32:0] stale_low_r;
  logic      [                      31:0] stale_high_r;
  logic      [                      32:0] base_low_r;
  logic      [                      31:0] base_high_r;
  logic      [                      31:0] base_add_high_r;
  logic      [              TS_LOW_W-1:0] base_add_r;
  logic      [                      32:0] add_low_r;
  logic      [                      31:0] add_high_r;
  logic      [                      31:0] launch_fix_r;
  logic      [                      31:0] stage_limit_r;
  logic                                   stage_late_r;
  logic      [                      31:0] step_limit_r;
  logic      [                       2:0] step_wait_r;
  logic                                   step_hold_r;
  logic                                   step_early_r;
  logic                                   pick_valid;
  nk_qhead_t                              pick;
  logic                                   pick_ready;
  logic                                   gate_sof_wait;
  logic                                   gate_sof;
  logic                                   gate_stale;
  logic                                   placed;
  logic                                   placed_r;
  logic                                   gate_eof;
  logic                                   long_rel;
  logic                                   drain_rel;
  logic                                   launch_push;
  logic      [                      31:0] launch_at;
  logic                                   gen_push;
  nk_word_t                               gen_word;
  logic                                   out_ready;

  // A job starts only with room for its launch
  assign job_pop = (state_r == ST_IDLE) && job_valid && i_sweep_idle && launch_room_job
                 && (step_wait_r == '0);
  assign o_busy  = (state_r != ST_IDLE) || job_valid;

  // Wire time and margin of the head, as in the guard band, four cycles
  // after its length. A generated frame has a fixed one.
  function automatic logic [17:0] wire_margin(input int len);
    int bytes;
    int wire_ns;
    bytes   = len + FCS_BYTES + 8 + (GMII ? 12 : 15);
    wire_ns = GMII ? bytes * 8 : (bytes * 4 + 4) / 5;
    return 18'(wire_ns + wire_ns / 1024);
  endfunction

  localparam logic [17:0] GEN_WM = wire_margin(GEN_BYTES);

  nk_egress_margin #(
      .GMII(GMII),
      .WM_W(18)
  ) u_margin (
      .i_clk(i_clk),
      .i_len(len_nxt),
      .o_wm (frame_wm)
  );

  always_comb begin
    o_tt_req_valid = 1'b0;
    o_tt_req       = '{op: TT_PEEK, vl: job_r.vl, head: head_r};
    if (state_r == ST_PEEK) begin
      o_tt_req_valid = 1'b1;
    end else if (state_r == ST_POP) begin
      o_tt_req_valid = 1'b1;
      o_tt_req.op    = TT_POP;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      case (state_r)
        ST_IDLE: begin
          if (job_pop) begin
            state_r <= ST_START;
          end
        end
        ST_START: begin
          if (job_r.kind == JOB_SYNC) begin
            state_r <= link_up_r ? ST_FETCH : ST_LONG;
          end else if (!link_up_r) begin
            state_r <= ST_IDLE;
          end else if (job_r.kind == JOB_TT) begin
            state_r <= tt_active ? ST_PEEK : ST_IDLE;
          end else begin
            state_r <= ST_GEN0;
          end
        end
        ST_PEEK: begin
          if (i_tt_req_ready) begin
            state_r <= ST_PEEK_WAIT;
          end
        end
        ST_PEEK_WAIT: begin
          if (i_tt_rsp_valid) begin
            state_r <= (i_tt_rsp.count == '0 || !link_up_r || !tt_active || stage_late_r
                        || step_early_r) ? ST_IDLE : ST_CHECK;
          end
        end
        ST_CHECK: begin
          state_r <= ST_POP;
        end
        ST_POP: begin
          if (i_tt_req_ready) begin
            state_r <= ST_POP_WAIT;
          end
        end
        ST_POP_WAIT: begin
          if (i_tt_rsp_valid) begin
            state_r <= link_up_r ? ST_SIZE : ST_LONG;
          end
        end
        ST_SIZE: begin
          if (!link_up_r || old_r || (32'(frame_wm) > job_r.win_len)) begin
            state_r <= ST_LONG;
          end else begin
            state_r <= ST_FETCH;
          end
        end
        ST_LONG: begin
          if (long_rel && i_rel_ready) begin
            state_r <= (link_up_r && job_r.kind == JOB_TT) ? ST_PEEK : ST_IDLE;
          end
        end
        ST_FETCH: begin
          if (pick_ready) begin
            state_r <= link_up_r ? ST_WAIT_SOF : ST_IDLE;
          end
        end
        ST_WAIT_SOF: begin
          if (!link_up_r) begin
            state_r <= ST_DRAIN;
          end else if (gate_sof) begin
            state_r <= gate_stale ? ST_PEEK : ST_WAIT_EOF;
          end
        end
        ST_WAIT_EOF: begin
          if (!link_up_r) begin
            state_r <= ST_DRAIN;
          end else if (gate_eof) begin
            state_r <= ST_IDLE;
          end
        end
        ST_GEN0: begin
          if (!link_up_r) begin
            state_r <= ST_DRAIN;
          end else if (out_ready) begin
            state_r <= ST_GEN1;
          end
        end
        ST_GEN1: begin
          if (!link_up_r) begin
            state_r <= ST_DRAIN;
          end else if (out_ready) begin
            state_r <= ST_IDLE;
          end
        end
        default: begin
          state_r <= ST_IDLE;
        end
      endcase
    end
  end

  always_comb begin
    len_nxt = len_r;
    if (state_r == ST_START) begin
      len_nxt = job_r.len;
    end
    if ((state_r == ST_PEEK_WAIT) && i_tt_rsp_valid) begin
      len_nxt = i_tt_rsp.head.len;
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_pop) begin
      job_r <= job_head;
    end
    if (state_r == ST_START) begin
      head_r <= job_r.head;
    end
    if ((state_r == ST_PEEK_WAIT) && i_tt_rsp_valid) begin
      head_r <= i_tt_rsp.head.head;
      old_r  <= (i_tt_rsp.old != '0);
    end
    len_r <= len_nxt;
  end

  // Stale limit, launch instant and SFD base of the job, each summed in two
  // 32-bit halves. They settle within four cycles of the job's start, long
  // before its first word reaches the gate. A window less than a cycle after
  // time 0 has no stale head.
  always_ff @(posedge i_clk) begin
    stale_low_r  <= {1'b0, job_r.launch[31:0]} - {1'b0, job_r.cycle_len};
    stale_high_r <= job_r.launch[63:32];
    if ((stale_high_r == '0) && stale_low_r[32]) begin
      stale_limit_r <= '0;
    end else begin
      stale_limit_r <= {stale_high_r - 32'(stale_low_r[32]), stale_low_r[31:0]};
    end

    add_low_r       <= {1'b0, SFD_OFFSET_TS[31:0]} - {1'b0, local_minus_mono_r[31:0]};
    add_high_r      <= local_minus_mono_r[63:32];
    base_add_r      <= {SFD_OFFSET_TS[63:32] - add_high_r - 32'(add_low_r[32]), add_low_r[31:0]};
    base_low_r      <= {1'b0, job_r.launch[15:0], 16'd0} + {1'b0, base_add_r[31:0]};
    base_high_r     <= job_r.launch[47:16];
    base_add_high_r <= base_add_r[63:32];
    sfd_base_r      <= {base_high_r + base_add_high_r + 32'(base_low_r[32]), base_low_r[31:0]};

    launch_fix_r    <= job_r.launch[31:0] + 32'(T_FIX_NS);
  end

  // ==========================================================================
  // Windows after a forward step
  // ==========================================================================

  // A forward step sets a limit L_STEP past the new local time, and a window
  // that starts before it sends no frame. The limit is read from now_r once
  // the step has reached it, and no job starts until then.
  localparam int STEP_SETTLE = 4;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_wait_r <= '0;
      step_hold_r <= 1'b0;
    end else if (i_step_valid) begin
      step_wait_r <= i_step_back ? 3'd0 : 3'(STEP_SETTLE);
      step_hold_r <= 1'b0;
    end else if (step_wait_r == 3'd1) begin
      step_wait_r <= '0;
      step_hold_r <= 1'b1;
    end else if (step_wait_r != '0) begin
      step_wait_r <= step_wait_r - 1'b1;
    end else if (step_hold_r && !later(step_limit_r, now_r)) begin
      step_hold_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_wait_r == 3'd1) begin
      step_limit_r <= now_r + 32'(L_STEP_NS);
    end
    step_early_r <= step_hold_r && later(step_limit_r, job_r.launch[31:0]);
  end

  // A head is examined only while its window starts at least L_STAGE ahead,
  // so that a frame is never placed after its launch. This applies when the
  // catch-up after a step is long, or the heads ahead of it were slow.
  always_ff @(posedge i_clk) begin
    stage_limit_r <= job_r.launch[31:0] - 32'(L_STAGE_NS);
    stage_late_r  <= later(now_r, stage_limit_r);
  end

  assign long_rel = (state_r == ST_LONG);
  // A head committed before the TT queues last opened is drained
  assign drain_rel = long_rel && (!(link_up_r && (job_r.kind == JOB_TT)) || old_r);

  assign pick_valid = (state_r == ST_FETCH);
  assign pick = '{head: head_r, len: len_r};

  // The launch instant is entered once the frame has passed its checks
  // The launch FIFO is held in reset while the link is down
  assign launch_push = ((state_r == ST_WAIT_SOF) && gate_sof && !gate_stale && link_up_r)
                     || ((state_r == ST_GEN1) && out_ready && link_up_r);
  assign launch_at = job_r.launch[31:0];

  assign placed_wm = (job_r.kind == JOB_GEN) ? GEN_WM : frame_wm;

  // The guard band learns of a frame from registers only, once its first
  // word waits at the gate with its stale verdict, and so never later than
  // the launch entry. Nothing but a link down stops such a frame.
  assign placed = link_up_r && !placed_r
                && (((state_r == ST_WAIT_SOF) && gate_sof_wait && !gate_stale)
                    || (state_r == ST_GEN1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      placed_r <= 1'b0;
    end else if (state_r == ST_IDLE) begin
      placed_r <= 1'b0;
    end else if (placed) begin
      placed_r <= 1'b1;
    end
  end

  assign o_placed_valid = placed;
  assign o_placed_launch = launch_at;
  assign o_placed_wm = placed_wm;

  // ==========================================================================
  // Generated frames
  // ==========================================================================

  nk_egress_gen #(
      .GEN_BYTES(GEN_BYTES)
  ) u_gen (
      .i_ct_marker (i_cfg.ct_marker),
      .i_vl        (job_r.vl),
      .i_sa        (job_r.sa),
      .i_ftype     (job_r.ftype),
      .i_cycle     (job_r.cycle),
      .i_membership(job_r.membership),
      .i_second    (state_r == ST_GEN1),
      .o_word      (gen_word)
  );

  assign gen_push = ((state_r == ST_GEN0) || (state_r == ST_GEN1)) && link_up_r;

  // ==========================================================================
  // Timed fetch
  // ==========================================================================

  logic                           fetch_valid;
  nk_word_t                       fetch_word;
  nk_host_meta_t                  fetch_meta;
  logic                           fetch_ready;
  logic                           fetch_rel_valid;
  logic          [CELL_IDX_W-1:0] fetch_rel_head;
  logic                           fetch_rel_drain;
  logic                           fetch_abort;
  logic                           fetch_abort_eof;
  // verilator lint_off UNUSEDSIGNAL
  // Poisoned frames are counted as they leave the gate
  logic                           fetch_ecc;
  // verilator lint_on UNUSEDSIGNAL

  nk_egress_fetch #(
      .WITH_META(1'b1)
  ) u_fetch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_link_up     (i_link_up),
      .o_abort       (fetch_abort),
      // verilator lint_off PINCONNECTEMPTY
      .o_idle        (),
      // verilator lint_on PINCONNECTEMPTY
      .i_pick_valid  (pick_valid),
      .i_pick        (pick),
      .o_pick_ready  (pick_ready),
      .o_rd_req_valid(o_rd_req_valid),
      .o_rd_req      (o_rd_req),
      .i_rd_req_ready(i_rd_req_ready),
      .i_rd_rsp_valid(i_rd_rsp_valid && i_rd_rsp_timed),
      .i_rd_rsp      (i_rd_rsp),
      .o_rel_valid   (fetch_rel_valid),
      .o_rel_head    (fetch_rel_head),
      .o_rel_drain   (fetch_rel_drain),
      .i_rel_ready   (i_rel_ready && !long_rel),
      .o_tx_valid    (fetch_valid),
      .o_tx_word     (fetch_word),
      .o_tx_meta     (fetch_meta),
      .i_tx_ready    (fetch_ready),
      .o_ecc_abort   (fetch_ecc),
      .o_abort_eof   (fetch_abort_eof)
  );

  // Long heads are released here, fetched frames by the fetch
  assign o_rel_valid = long_rel || fetch_rel_valid;
  assign o_rel_head  = long_rel ? head_r : fetch_rel_head;
  assign o_rel_drain = long_rel ? drain_rel : fetch_rel_drain;
  assign o_rel_long  = long_rel && !drain_rel;

  // ==========================================================================
  // Check and patch
  // ==========================================================================

  logic     advance;
  logic     gate_valid;
  nk_word_t gate_word;
  logic     gate_cut;
  logic     ttx_cut_r;
  logic     lost_end;
  logic     ttx_bad;
  logic     lost_bad_r;
  logic     lost_good_r;

  assign out_ready   = !o_ttx_valid || i_ttx_ready;
  assign advance     = out_ready && !gen_push;
  assign fetch_ready = advance || !link_up_r;

  nk_egress_gate #(
      .EN_RESIDENCE(EN_RESIDENCE)
  ) u_gate (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_advance    (advance),
      .i_valid      (fetch_valid),
      .i_word       (fetch_word),
      .i_cut        (fetch_abort && fetch_word.eof),
      .i_meta       (fetch_meta),
      .i_check_stale(job_r.kind == JOB_TT),
      .i_patch      (job_r.kind == JOB_SYNC),
      .i_stale_limit(stale_limit_r),
      .i_sfd_base   (sfd_base_r),
      .o_sof_wait   (gate_sof_wait),
      .o_sof        (gate_sof),
      .o_stale      (gate_stale),
      .o_eof        (gate_eof),
      .o_valid      (gate_valid),
      .o_word       (gate_word),
      .o_cut        (gate_cut)
  );

  // Stale heads are counted a cycle late
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stale <= 1'b0;
    end else begin
      o_stale <= gate_sof && gate_stale;
    end
  end

  always_ff @(posedge i_clk) begin
    o_stale_vl <= job_r.vl;
  end

  // ==========================================================================
  // Timed stream
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ttx_valid <= 1'b0;
    end else if (out_ready) begin
      o_ttx_valid <= (gen_push && link_up_r) || gate_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_ready) begin
      o_ttx_word <= gen_push ? gen_word : gate_word;
      ttx_cut_r  <= !gen_push && gate_cut;
    end
  end

  // A poisoned frame is counted as its last word is handed over, and the MAC
  // counts the others as they leave the pins. A frame that the fetch ended
  // at link down is counted drained by the fetch instead, even when the link
  // is back by the time its last word gets here.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ecc_abort <= 1'b0;
    end else begin
      o_ecc_abort <= ttx_bad || lost_bad_r;
    end
  end

  assign ttx_bad = o_ttx_valid && i_ttx_ready && o_ttx_word.eof && o_ttx_word.err && !ttx_cut_r;

  // Lost frame ends
  // In the first cycle of link down the fetch may drop the last word of a
  // frame that it has not cut yet, so that frame is counted here. A poisoned
  // one waits while a handed-over frame is counted.
  assign lost_end = fetch_valid && fetch_ready && !advance && fetch_word.eof && !fetch_abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_bad_r  <= 1'b0;
      lost_good_r <= 1'b0;
    end else begin
      lost_bad_r  <= (lost_end && fetch_word.err) || (lost_bad_r && ttx_bad);
      lost_good_r <= lost_end && !fetch_word.err;
    end
  end

  assign o_abort_eof = fetch_abort_eof || lost_good_r;


  // ==========================================================================
  // Launch
  // ==========================================================================

  typedef struct packed {
    logic [31:0] launch;
    logic [31:0] finish;
  } launch_t;

  logic    launch_valid;
  launch_t launch_head;
  launch_t launch_in;
  logic    launch_pop;
  logic    launch_due_r;
  logic    launch_block_r;
  logic    launch_room;
  logic    launch_seen_r;
  logic [31:0] launch_head_r;

  assign launch_in = '{launch: launch_at, finish: launch_fix_r + 32'(placed_wm)};

  nk_fifo #(
      .WIDTH($bits(launch_t)),
      .DEPTH(LAUNCH_DEPTH)
  ) u_launch_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n && link_up_r),
      .i_wr_valid(launch_push),
      .i_wr_data (launch_in),
      .o_wr_ready(launch_room),
      .o_rd_valid(launch_valid),
      .o_rd_data (launch_head),
      .i_rd_ready(launch_pop),
      .o_count   (launch_count)
  );

  // The head's instant is compared from a register, so a head is due only
  // once it has been at the head for a cycle. Launches are far further apart.
  always_ff @(posedge i_clk) begin
    launch_head_r <= launch_head.launch;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      launch_seen_r  <= 1'b0;
      launch_due_r   <= 1'b0;
      launch_block_r <= 1'b0;
      o_ttx_launch   <= 1'b0;
    end else begin
      launch_seen_r  <= launch_valid && !launch_pop;
      launch_due_r   <= launch_valid && launch_seen_r && !later(launch_head_r, now_r);
      launch_block_r <= launch_pop;
      o_ttx_launch   <= launch_pop;
    end
  end

  assign launch_pop = launch_valid && launch_due_r && !launch_block_r;
  assign launch_room_job = 32'(launch_count) < LAUNCH_DEPTH - 1;
  // A taken window holds steps from the cycle it is taken
  assign o_staged = (launch_count != '0) || o_busy || i_take_near || gen_due_r || i_sync_valid;

  // Launches are in staging order, so the first pending one is the next
  always_comb begin
    o_next_valid = link_up_r && (launch_valid || (state_r != ST_IDLE) || job_valid);
    o_next_launch = launch_valid ? launch_head.launch
                  : ((state_r != ST_IDLE) ? job_r.launch[31:0] : job_head.launch[31:0]);
  end

  assign o_launched_valid = launch_pop;
  assign o_launched_end   = launch_head.finish;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_job_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !job_push || job_room)
  else $error("nk_egress_tt: job FIFO overflow on port %0d", PORT_ID);

  a_launch_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !launch_push || launch_room)
  else $error("nk_egress_tt: launch FIFO overflow");

  a_tt_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_tt_req_valid && !i_tt_req_ready |=> o_tt_req_valid && $stable(
      o_tt_req
  ))
  else $error("nk_egress_tt: TT request withdrawn");

  a_tt_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !i_tt_rsp_valid || (state_r == ST_PEEK_WAIT) || (state_r == ST_POP_WAIT)
                   || !i_sweep_idle)
  else $error("nk_egress_tt: TT response with no request");

  a_tt_placed_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   launch_push && (job_r.kind == JOB_TT) |-> later(launch_at, now_r))
  else $error("nk_egress_tt: TT frame of VL %03h placed after its launch on port %0d", job_r.vl, PORT_ID);

  a_placed_before_launch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch_push |-> placed || placed_r)
  else $error("nk_egress_tt: launch entered for a frame the guard band has not seen");

  a_placed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch_push |=> !placed)
  else $error("nk_egress_tt: frame placed twice");

  a_one_frame_in_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(gen_push && gate_valid && advance))
  else $error("nk_egress_tt: generated frame meets a fetched one");

`endif

endmodule
