// ============================================================================
// hld_eng_sched.v : slot scheduler, job control and health monitor
// ============================================================================

`include "hld_defs.vh"

// Vectors are flattened with basis j at [48j+47:48j] as {im[23:0], re[23:0]}.
module hld_eng_sched (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // configuration
    input wire [                `HLD_SLOT_LEN_W-1:0] slot_len,
    input wire [               `HLD_NUM_BASIS_W-1:0] num_basis,
    input wire [              `HLD_NMSE_LIMIT_W-1:0] nmse_margin,
    input wire [              `HLD_NMSE_LIMIT_W-1:0] nmse_ceiling,
    input wire [     `HLD_NUM_PATHS*`HLD_MODE_W-1:0] mode_req,
    input wire [`HLD_NUM_PATHS*`HLD_JOB_SLOTS_W-1:0] period,
    input wire [`HLD_NUM_PATHS*`HLD_JOB_SLOTS_W-1:0] deadline,
    input wire [`HLD_NUM_PATHS*`HLD_JOB_SLOTS_W-1:0] phase,
    input wire [     `HLD_NUM_PATHS*`HLD_GAIN_W-1:0] gain_ref,
    input wire [                 `HLD_NUM_PATHS-1:0] quarantine_clear,

    // fault limit taken by the job of each path
    input wire [`HLD_NUM_PATHS*`HLD_FAULT_LIMIT_W-1:0] job_fault_limit,

    // software access to the coefficient store, held until ack
    input  wire                         store_req,
    input  wire                         store_wr,
    input  wire [`HLD_STORE_ADDR_W-1:0] store_addr,
    input  wire [  `HLD_REG_DATA_W-1:0] store_wdata,
    output wire                         store_ack,
    output wire [  `HLD_REG_DATA_W-1:0] store_rdata,

    // capture
    output wire                       cap_start,
    output wire [`HLD_PATH_SEL_W-1:0] cap_path,
    output wire                       cap_abort,
    input  wire                       cap_busy,
    input  wire                       cap_done,
    input  wire [ `HLD_OUTCOME_W-1:0] cap_result,
    input  wire [   `HLD_INDEX_W-1:0] cap_index,

    // alignment
    output wire                      align_start,
    output wire                      align_abort,
    output wire [   `HLD_GAIN_W-1:0] align_gain_ref,
    output wire                      align_gain_latch,
    input  wire                      align_busy,
    input  wire                      align_done,
    input  wire [`HLD_OUTCOME_W-1:0] align_result,
    input  wire [   `HLD_GAIN_W-1:0] align_gain_out,
    input  wire [   `HLD_NMSE_W-1:0] align_nmse,

    // accumulation
    output wire                       acc_start,
    output wire                       acc_abort,
    output wire [     `HLD_VEC_W-1:0] acc_vec,
    output wire [`HLD_LUT_ADDR_W-1:0] acc_bin,
    input  wire                       acc_busy,
    input  wire                       acc_done,
    input  wire [`HLD_LUT_ADDR_W-1:0] acc_highest_bin,

    // solve
    output wire                          sol_start,
    output wire                          sol_mode,
    output wire [   `HLD_PATH_SEL_W-1:0] sol_path,
    output wire [   `HLD_LUT_ADDR_W-1:0] sol_bin,
    output wire                          sol_abort,
    output wire [        `HLD_VEC_W-1:0] sol_vec,
    input  wire                          sol_busy,
    input  wire                          sol_done,
    input  wire [    `HLD_OUTCOME_W-1:0] sol_result,
    input  wire [   `HLD_LUT_ADDR_W-1:0] sol_result_bin,
    input  wire                          sol_vector_valid,
    input  wire [`HLD_BASIS_INDEX_W-1:0] sol_vector_index,
    input  wire [     2*`HLD_COEF_W-1:0] sol_vector_data,

    // paths
    input  wire [`HLD_NUM_PATHS-1:0] ev_swap_done,
    input  wire [`HLD_NUM_PATHS-1:0] swap_armed,
    input  wire [`HLD_NUM_PATHS-1:0] swap_held,
    input  wire [`HLD_NUM_PATHS-1:0] dpd_bank,
    output wire [`HLD_NUM_PATHS-1:0] arm_req,
    output wire [`HLD_NUM_PATHS-1:0] engine_owns,
    output wire [`HLD_NUM_PATHS-1:0] engine_owns_next,

    // clocks at which a job takes its configuration
    output wire [`HLD_NUM_PATHS-1:0] job_take,
    output wire                      job_hand,

    // status
    output wire [      `HLD_NUM_PATHS*`HLD_MODE_W-1:0] mode,
    output wire [`HLD_NUM_PATHS*`HLD_JOB_STATUS_W-1:0] job_status,
    output wire [     `HLD_NUM_PATHS*`HLD_SLACK_W-1:0] min_slack,
    output wire [      `HLD_NUM_PATHS*`HLD_NMSE_W-1:0] last_nmse,
    output wire [     `HLD_NUM_PATHS*`HLD_INDEX_W-1:0] capture_index,
    output wire [                  `HLD_NUM_PATHS-1:0] gain_ref_wr,
    output wire [                     `HLD_GAIN_W-1:0] gain_ref_wdata,
    output wire [               `HLD_ENG_STATUS_W-1:0] eng_status,
    output wire [               `HLD_SLOT_INDEX_W-1:0] slot_index,

    // events, one clock each
    output wire [`HLD_NUM_PATHS-1:0] ev_fault,
    output wire [`HLD_NUM_PATHS-1:0] ev_miss,
    output wire [`HLD_NUM_PATHS-1:0] ev_complete,
    output wire [`HLD_NUM_PATHS-1:0] ev_quarantine
);


    // ------------------------------------------------------------------------
    // Sizes, states and codes
    // ------------------------------------------------------------------------
    localparam NUM_PATHS = `HLD_NUM_PATHS;
    localparam PATH_W = `HLD_PATH_SEL_W;
    localparam OUT_W = `HLD_OUTCOME_W;
    localparam BIN_W = `HLD_LUT_ADDR_W;
    localparam NMSE_W = `HLD_NMSE_W;
    localparam INDEX_W = `HLD_INDEX_W;
    localparam COUNT_W = `HLD_SLOT_LEN_W;
    localparam SLOT_W = `HLD_SLOT_INDEX_W;
    localparam LEFT_W = `HLD_SLOT_LEFT_W;
    localparam MODE_W = `HLD_MODE_W;
    localparam KIND_W = `HLD_JOB_KIND_W;
    localparam SLOTS_W = `HLD_JOB_SLOTS_W;
    localparam GAIN_W = `HLD_GAIN_W;
    localparam STATUS_W = `HLD_JOB_STATUS_W;
    localparam SLACK_W = `HLD_SLACK_W;
    localparam ENG_STATUS_W = `HLD_ENG_STATUS_W;
    localparam LIMIT_W = `HLD_FAULT_LIMIT_W;
    localparam ENG_PAD_W = ENG_STATUS_W - BIN_W - 3 * PATH_W - 2;

    localparam [COUNT_W-1:0] CLOCK_END = 0;
    localparam [COUNT_W-1:0] CLOCK_MODE = 1;
    localparam [COUNT_W-1:0] CLOCK_RELEASE = 2;
    localparam [COUNT_W-1:0] CLOCK_SLACK = 3;
    localparam [COUNT_W-1:0] CLOCK_DISPATCH = 4;
    localparam [COUNT_W-1:0] CLOCK_LATE = 7;
    localparam [COUNT_W-1:0] SLOT_LEN_MIN = `HLD_SLOT_LEN_MIN;
    localparam [COUNT_W-1:0] SLOT_LAST_MIN = SLOT_LEN_MIN - 1'b1;

    localparam [KIND_W-1:0] KIND_ADAPT = 2'd1;
    localparam [KIND_W-1:0] KIND_CONVERT = 2'd2;

    localparam FRONT_W = 4;
    localparam [FRONT_W-1:0] FRONT_IDLE = 4'd0;
    localparam [FRONT_W-1:0] FRONT_DISPATCHED = 4'd1;
    localparam [FRONT_W-1:0] FRONT_CAP = 4'd2;
    localparam [FRONT_W-1:0] FRONT_ALIGN_GO = 4'd3;
    localparam [FRONT_W-1:0] FRONT_ALIGN = 4'd4;
    localparam [FRONT_W-1:0] FRONT_ACC_WAIT = 4'd5;
    localparam [FRONT_W-1:0] FRONT_ACC_GO = 4'd6;
    localparam [FRONT_W-1:0] FRONT_ACC = 4'd7;
    localparam [FRONT_W-1:0] FRONT_READY = 4'd8;
    localparam [FRONT_W-1:0] FRONT_END = 4'd9;

    localparam BACK_W = 3;
    localparam [BACK_W-1:0] BACK_IDLE = 3'd0;
    localparam [BACK_W-1:0] BACK_WAIT = 3'd1;
    localparam [BACK_W-1:0] BACK_GO = 3'd2;
    localparam [BACK_W-1:0] BACK_SOLVE = 3'd3;
    localparam [BACK_W-1:0] BACK_DONE = 3'd4;

    localparam [OUT_W-1:0] OUT_NONE = `HLD_OUT_NONE;
    localparam [OUT_W-1:0] OUT_COMMITTED = `HLD_OUT_COMMITTED;
    localparam [BIN_W-1:0] BIN_TOP = {BIN_W{1'b1}};

    // Units report success as none or committed, anything else ends the job
    function result_ok;
        input [OUT_W-1:0] code;
        begin
            result_ok = (code == OUT_NONE) || (code == OUT_COMMITTED);
        end
    endfunction

    // ------------------------------------------------------------------------
    // Slot counter
    // ------------------------------------------------------------------------
    reg  [COUNT_W-1:0] count_reg;
    reg  [COUNT_W-1:0] slot_last_reg;
    reg  [ SLOT_W-1:0] slot_index_reg;
    wire               slot_wrap;
    wire               stage_end;
    wire               stage_mode;
    wire               stage_release;
    wire               stage_slack;
    wire               stage_dispatch;

    // Each slot takes its length in its clock 0, so a write performed in the
    // last clock of a slot sets the next one. A length below the minimum
    // makes a slot of the minimum, which holds every fixed clock of a slot
    // and the serial release test of the next slot (34 clocks from clock 3).
    wire               count_first;
    wire               len_short;

    assign count_first = (count_reg == {COUNT_W{1'b0}});
    assign len_short   = (slot_len < SLOT_LEN_MIN);
    assign slot_wrap   = (count_reg == slot_last_reg);

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            count_reg      <= {COUNT_W{1'b0}};
            slot_last_reg  <= SLOT_LAST_MIN;
            slot_index_reg <= {SLOT_W{1'b0}};
        end else begin
            if (count_first) begin
                slot_last_reg <= len_short ? SLOT_LAST_MIN : slot_len - 1'b1;
            end
            if (slot_wrap) begin
                count_reg      <= {COUNT_W{1'b0}};
                slot_index_reg <= slot_index_reg + 1'b1;
            end else begin
                count_reg <= count_reg + 1'b1;
            end
        end
    end

    // Boundary steps run on the first five clocks of a slot
    assign stage_end      = !clear && (count_reg == CLOCK_END);
    assign stage_mode     = !clear && (count_reg == CLOCK_MODE);
    assign stage_release  = !clear && (count_reg == CLOCK_RELEASE);
    assign stage_slack    = !clear && (count_reg == CLOCK_SLACK);
    assign stage_dispatch = !clear && (count_reg == CLOCK_DISPATCH);

    // ------------------------------------------------------------------------
    // Job registers
    // ------------------------------------------------------------------------
    reg  [         FRONT_W-1:0] front_reg;
    reg  [         FRONT_W-1:0] front_next;
    reg  [          PATH_W-1:0] front_path_reg;
    reg  [          PATH_W-1:0] front_path_next;
    reg                         gain_latch_reg;
    reg                         gain_latch_next;
    reg  [           BIN_W-1:0] acc_bin_reg;
    reg  [           BIN_W-1:0] acc_bin_next;
    reg  [           BIN_W-1:0] capture_bin_reg;
    reg  [           BIN_W-1:0] capture_bin_next;
    reg  [          BACK_W-1:0] back_reg;
    reg  [          BACK_W-1:0] back_next;
    reg  [          PATH_W-1:0] back_path_reg;
    reg  [          PATH_W-1:0] back_path_next;
    reg                         back_convert_reg;
    reg                         back_convert_next;
    reg  [           BIN_W-1:0] back_bin_reg;
    reg  [           BIN_W-1:0] back_bin_next;
    reg  [          PATH_W-1:0] last_solve_reg;
    reg  [          PATH_W-1:0] last_solve_next;
    reg  [          PATH_W-1:0] solve_path_reg;
    reg                         cap_abort_reg;
    reg                         cap_abort_next;
    reg                         align_abort_reg;
    reg                         align_abort_next;
    reg                         acc_abort_reg;
    reg                         acc_abort_next;
    reg                         sol_abort_reg;
    reg                         sol_abort_next;
    reg  [          GAIN_W-1:0] job_gain_reg;
    reg  [          GAIN_W-1:0] job_gain_next;

    // ------------------------------------------------------------------------
    // Per-path state
    // ------------------------------------------------------------------------
    wire [       NUM_PATHS-1:0] pending;
    wire [       NUM_PATHS-1:0] released;
    wire [       NUM_PATHS-1:0] release_kept;
    wire [       NUM_PATHS-1:0] eligible;
    wire [NUM_PATHS*LEFT_W-1:0] time_left;
    wire [NUM_PATHS*KIND_W-1:0] job_kind;
    wire [       NUM_PATHS-1:0] solve_decision;
    wire [       NUM_PATHS-1:0] in_front;
    wire [       NUM_PATHS-1:0] in_back;
    wire [       NUM_PATHS-1:0] good_slot;
    wire [       NUM_PATHS-1:0] good_valid;
    wire [       NUM_PATHS-1:0] applied_slot;
    wire [ NUM_PATHS*BIN_W-1:0] applied_bin;
    wire [       NUM_PATHS-1:0] quarantined;
    wire [       NUM_PATHS-1:0] dispatch;
    wire [       NUM_PATHS-1:0] front_sel;
    wire [       NUM_PATHS-1:0] back_sel;

    wire                        cap_ok;
    wire                        align_ok;
    reg                         late_reg;
    reg                         late_next;
    reg                         late_job_reg;
    reg                         late_job_next;
    reg  [          PATH_W-1:0] late_path_reg;
    reg  [          PATH_W-1:0] late_path_next;
    reg  [           OUT_W-1:0] late_code_reg;
    reg  [           OUT_W-1:0] late_code_next;
    reg  [         INDEX_W-1:0] late_index_reg;
    reg  [         INDEX_W-1:0] late_index_next;
    wire                        cap_late;
    wire                        late_now;
    wire                        late_final;
    wire                        late_event;
    wire [          PATH_W-1:0] late_path;
    wire [           OUT_W-1:0] late_code;
    wire [         INDEX_W-1:0] job_index;
    wire                        cap_event;
    wire                        front_end_event;
    wire [           OUT_W-1:0] front_code;
    wire                        nmse_event;
    wire                        acc_event;
    wire                        sol_event;
    wire [          SLOT_W-1:0] next_slot;

    assign cap_ok = result_ok(cap_result);
    assign align_ok = result_ok(align_result);
    assign cap_event = (front_reg == FRONT_CAP) && cap_done && !stage_end && !late_reg;
    assign nmse_event = (front_reg == FRONT_ALIGN) && align_done && !stage_end && align_ok;
    assign front_end_event = !stage_end && (((front_reg == FRONT_CAP) && cap_done && !cap_ok && !late_reg) ||
        ((front_reg == FRONT_ALIGN) && align_done && !align_ok));
    assign front_code = (front_reg == FRONT_CAP) ? cap_result : align_result;
    assign acc_event = (front_reg == FRONT_ACC) && acc_done && !stage_end;
    assign sol_event = (back_reg == BACK_SOLVE) && sol_done && !stage_end;
    assign next_slot = slot_index_reg + 1'b1;

    // ------------------------------------------------------------------------
    // Capture result after the boundary
    // ------------------------------------------------------------------------
    // A capture cut by the boundary reports its last in-slot checks up to
    // clock 6, apart from the next job's capture. Its job ends in clock 7
    // whatever the clock of the result. A result in clock 0 still ends the
    // job in step 1.
    assign cap_late = stage_end && (front_reg == FRONT_CAP) && !cap_done;
    assign late_now = stage_end && (front_reg == FRONT_CAP) && cap_done;
    assign late_final = late_job_reg && !stage_end && (count_reg == CLOCK_LATE);
    assign late_event = late_now || late_final;
    assign late_path = stage_end ? front_path_reg : late_path_reg;
    assign late_code = stage_end ? cap_result : late_code_reg;
    assign job_index = late_final ? late_index_reg : cap_index;

    always @* begin
        late_next       = late_reg && !cap_done && !late_final;
        late_job_next   = late_job_reg && !late_final;
        late_path_next  = late_path_reg;
        late_code_next  = late_code_reg;
        late_index_next = late_index_reg;
        if (late_reg && cap_done) begin
            late_code_next  = cap_result;
            late_index_next = cap_index;
        end
        if (stage_end) begin
            late_next      = cap_late;
            late_job_next  = cap_late;
            late_path_next = front_path_reg;
            late_code_next = OUT_NONE;
        end
    end

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            late_reg      <= 1'b0;
            late_job_reg  <= 1'b0;
            late_path_reg <= {PATH_W{1'b0}};
            late_code_reg <= OUT_NONE;
        end else begin
            late_reg      <= late_next;
            late_job_reg  <= late_job_next;
            late_path_reg <= late_path_next;
            late_code_reg <= late_code_next;
        end
    end

    always @(posedge clk) begin
        late_index_reg <= late_index_next;
    end

    genvar path;
    generate
        for (path = 0; path < NUM_PATHS; path = path + 1) begin : g_path
            assign front_sel[path] = (front_path_reg == path);
            assign back_sel[path]  = (back_path_reg == path);

            hld_eng_sched_path u_path (
                .clk             (clk),
                .rst_n           (rst_n),
                .clear           (clear),
                .stage_end       (stage_end),
                .stage_mode      (stage_mode),
                .stage_release   (stage_release),
                .stage_slack     (stage_slack),
                .next_slot       (next_slot),
                .mode_req        (mode_req[MODE_W*path+:MODE_W]),
                .period          (period[SLOTS_W*path+:SLOTS_W]),
                .deadline        (deadline[SLOTS_W*path+:SLOTS_W]),
                .phase           (phase[SLOTS_W*path+:SLOTS_W]),
                .fault_limit     (job_fault_limit[LIMIT_W*path+:LIMIT_W]),
                .nmse_margin     (nmse_margin),
                .nmse_ceiling    (nmse_ceiling),
                .quarantine_clear(quarantine_clear[path]),
                .dpd_bank        (dpd_bank[path]),
                .ev_swap_done    (ev_swap_done[path]),
                .swap_armed      (swap_armed[path]),
                .swap_held       (swap_held[path]),
                .dispatch        (dispatch[path]),
                .cap_end         (cap_event && front_sel[path]),
                .cap_late        (cap_late && front_sel[path]),
                .late_end        (late_event && (late_path == path)),
                .late_code       (late_code),
                .cap_index       (job_index),
                .front_end       (front_end_event && front_sel[path]),
                .front_code      (front_code),
                .front_nmse_valid(nmse_event && front_sel[path]),
                .front_nmse      (align_nmse),
                .front_acc_done  (acc_event && front_sel[path]),
                .back_done       (sol_event && back_sel[path]),
                .back_code       (sol_result),
                .back_bin        (sol_result_bin),
                .pending         (pending[path]),
                .released        (released[path]),
                .release_kept    (release_kept[path]),
                .time_left       (time_left[LEFT_W*path+:LEFT_W]),
                .job_kind        (job_kind[KIND_W*path+:KIND_W]),
                .solve_decision  (solve_decision[path]),
                .in_front        (in_front[path]),
                .in_back         (in_back[path]),
                .good_slot       (good_slot[path]),
                .good_valid      (good_valid[path]),
                .applied_slot    (applied_slot[path]),
                .applied_bin     (applied_bin[BIN_W*path+:BIN_W]),
                .arm_req         (arm_req[path]),
                .mode            (mode[MODE_W*path+:MODE_W]),
                .engine_owns     (engine_owns[path]),
                .engine_owns_next(engine_owns_next[path]),
                .quarantined     (quarantined[path]),
                .job_status      (job_status[STATUS_W*path+:STATUS_W]),
                .min_slack       (min_slack[SLACK_W*path+:SLACK_W]),
                .last_nmse       (last_nmse[NMSE_W*path+:NMSE_W]),
                .capture_index   (capture_index[INDEX_W*path+:INDEX_W]),
                .ev_fault        (ev_fault[path]),
                .ev_miss         (ev_miss[path]),
                .ev_complete     (ev_complete[path]),
                .ev_quarantine   (ev_quarantine[path])
            );
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Earliest deadline first
    // ------------------------------------------------------------------------
    // Jobs released at this boundary take the slot. An older pending job is
    // only served in a slot where no path has a release.
    wire any_released;

    assign any_released = |released;
    assign eligible     = pending & (release_kept | {NUM_PATHS{!any_released}});

    // Pairs (0, 1) and (2, 3) first, the lower path wins a tie
    wire signed [LEFT_W-1:0] left0 = time_left[0+:LEFT_W];
    wire signed [LEFT_W-1:0] left1 = time_left[LEFT_W+:LEFT_W];
    wire signed [LEFT_W-1:0] left2 = time_left[2*LEFT_W+:LEFT_W];
    wire signed [LEFT_W-1:0] left3 = time_left[3*LEFT_W+:LEFT_W];

    wire                     pick_low_a = eligible[0] && (!eligible[1] || (left0 <= left1));
    wire                     pick_low_b = eligible[2] && (!eligible[3] || (left2 <= left3));
    wire                     have_a = eligible[0] || eligible[1];
    wire                     have_b = eligible[2] || eligible[3];
    wire signed [LEFT_W-1:0] left_a = pick_low_a ? left0 : left1;
    wire signed [LEFT_W-1:0] left_b = pick_low_b ? left2 : left3;
    wire                     pick_a = have_a && (!have_b || (left_a <= left_b));
    wire        [PATH_W-1:0] chosen = pick_a ? {1'b0, !pick_low_a} : {1'b1, !pick_low_b};
    wire                     dispatch_valid;

    // The front unit is free by now, a late job was aborted at the boundary
    assign dispatch_valid = stage_dispatch && (have_a || have_b) && (front_reg == FRONT_IDLE);

    generate
        for (path = 0; path < NUM_PATHS; path = path + 1) begin : g_dispatch
            assign dispatch[path] = dispatch_valid && (chosen == path);
        end
    endgenerate

    // The job takes its configuration in the clock after its dispatch, the
    // capture start, and the solve copy moves on at every boundary.
    reg [NUM_PATHS-1:0] job_take_reg;

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            job_take_reg <= {NUM_PATHS{1'b0}};
        end else begin
            job_take_reg <= dispatch;
        end
    end

    assign job_take = job_take_reg;
    assign job_hand = stage_end;

    // ------------------------------------------------------------------------
    // Coefficient store
    // ------------------------------------------------------------------------
    wire [KIND_W-1:0] front_kind;
    wire              acc_ready;
    wire              sol_ready;
    wire              load_start;
    wire              copy_start;
    wire              save_start;
    wire              sol_take;

    assign front_kind = job_kind[KIND_W*front_path_reg+:KIND_W];
    assign load_start = (front_reg == FRONT_DISPATCHED) && (front_kind == KIND_ADAPT);
    assign save_start = sol_event && !back_convert_reg;

    // A starting-vector job reads its vector in its solve slot. The engine
    // owns the store of a path in ADAPT and the mode holds through the job,
    // so these are the words of its clock 5.
    assign copy_start = stage_end && (front_reg == FRONT_READY) && (front_kind == KIND_CONVERT);

    // The applied set of a solving job goes to the solver as the job enters
    // the go state. A starting vector is already in place.
    assign sol_take   = !clear && (back_next == BACK_GO) && (back_reg != BACK_GO) &&
        !back_convert_next;

    hld_eng_sched_store u_store (
        .clk           (clk),
        .rst_n         (rst_n),
        .clear         (clear),
        .store_req     (store_req),
        .store_wr      (store_wr),
        .store_addr    (store_addr),
        .store_wdata   (store_wdata),
        .store_ack     (store_ack),
        .store_rdata   (store_rdata),
        .good_slot     (good_slot),
        .good_valid    (good_valid),
        .slot_end      (stage_end),
        .load_start    (load_start),
        .load_path     (front_path_reg),
        .load_slot     (applied_slot[front_path_reg]),
        .acc_ready     (acc_ready),
        .acc_vec       (acc_vec),
        .copy_start    (copy_start),
        .copy_path     (front_path_reg),
        .copy_slot     (!good_slot[front_path_reg]),
        .copy_converted(sol_event && back_convert_reg),
        .sol_ready     (sol_ready),
        .sol_take      (sol_take),
        .sol_vec       (sol_vec),
        .capture_clear (sol_start && !back_convert_reg),
        .vector_valid  (sol_vector_valid && (back_reg == BACK_SOLVE)),
        .vector_index  (sol_vector_index),
        .vector_data   (sol_vector_data),
        .save_start    (save_start),
        .save_path     (back_path_reg),
        .save_slot     (!good_slot[back_path_reg])
    );

    // ------------------------------------------------------------------------
    // Capture, alignment and accumulation of the dispatched job
    // ------------------------------------------------------------------------
    wire front_active;
    wire front_abort;

    assign front_abort = cap_abort_reg || align_abort_reg || acc_abort_reg;

    assign front_active = (front_reg != FRONT_IDLE) && (front_reg != FRONT_READY) &&
        (front_reg != FRONT_END);

    always @* begin
        front_next       = front_reg;
        front_path_next  = front_path_reg;
        gain_latch_next  = gain_latch_reg;
        acc_bin_next     = acc_bin_reg;
        capture_bin_next = capture_bin_reg;
        cap_abort_next   = 1'b0;
        align_abort_next = 1'b0;
        acc_abort_next   = 1'b0;
        job_gain_next    = job_gain_reg;

        if (stage_end) begin
            // work left over from the dispatch slot is an overrun
            cap_abort_next   = (front_reg == FRONT_CAP);
            align_abort_next = (front_reg == FRONT_ALIGN_GO) || (front_reg == FRONT_ALIGN);
            acc_abort_next   = (front_reg == FRONT_ACC_GO) || (front_reg == FRONT_ACC);
            front_next       = FRONT_IDLE;
        end else begin
            case (front_reg)
                FRONT_IDLE: begin
                    if (dispatch_valid) begin
                        front_next      = FRONT_DISPATCHED;
                        front_path_next = chosen;
                    end
                end
                FRONT_DISPATCHED: begin
                    if ((front_kind == KIND_CONVERT) || cap_start) begin
                        front_next = (front_kind == KIND_CONVERT) ? FRONT_READY : FRONT_CAP;
                    end
                    acc_bin_next    = (front_kind == KIND_CONVERT) ? BIN_TOP :
                        applied_bin[BIN_W*front_path_reg+:BIN_W];
                    job_gain_next = gain_ref[GAIN_W*front_path_reg+:GAIN_W];
                    gain_latch_next = (front_kind == KIND_ADAPT) &&
                        (gain_ref[GAIN_W*front_path_reg+:GAIN_W] == {GAIN_W{1'b0}});
                end
                FRONT_CAP: begin
                    if (cap_done && !late_reg) begin
                        front_next = cap_ok ? FRONT_ALIGN_GO : FRONT_END;
                    end
                end
                FRONT_ALIGN_GO: front_next = FRONT_ALIGN;
                FRONT_ALIGN: begin
                    if (align_done) begin
                        front_next = solve_decision[front_path_reg] ? FRONT_ACC_WAIT : FRONT_END;
                    end
                end
                FRONT_ACC_WAIT: begin
                    if (acc_ready) begin
                        front_next = FRONT_ACC_GO;
                    end
                end
                FRONT_ACC_GO:   front_next = FRONT_ACC;
                FRONT_ACC: begin
                    if (acc_done) begin
                        front_next       = FRONT_READY;
                        capture_bin_next = acc_highest_bin;
                    end
                end
                default:        ;
            endcase
        end
    end

    // ------------------------------------------------------------------------
    // Solve of the previous job
    // ------------------------------------------------------------------------
    always @* begin
        back_next         = back_reg;
        back_path_next    = back_path_reg;
        back_convert_next = back_convert_reg;
        back_bin_next     = back_bin_reg;
        last_solve_next   = last_solve_reg;
        sol_abort_next    = 1'b0;

        if (stage_end) begin
            sol_abort_next = (back_reg == BACK_SOLVE);
            back_next      = BACK_IDLE;
            if (front_reg == FRONT_READY) begin
                back_path_next    = front_path_reg;
                back_convert_next = (front_kind == KIND_CONVERT);
                back_bin_next     = (front_kind == KIND_CONVERT) ? BIN_TOP : capture_bin_reg;
                back_next         = (front_kind == KIND_CONVERT) ? BACK_WAIT : BACK_GO;
            end
        end else begin
            case (back_reg)
                BACK_WAIT: begin
                    if (sol_ready) begin
                        back_next = BACK_GO;
                    end
                end
                BACK_GO: begin
                    if (sol_start) begin
                        back_next = BACK_SOLVE;
                    end
                end
                BACK_SOLVE: begin
                    if (sol_done) begin
                        back_next       = BACK_DONE;
                        last_solve_next = back_path_reg;
                    end
                end
                default: ;
            endcase
        end
    end

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            front_reg        <= FRONT_IDLE;
            front_path_reg   <= {PATH_W{1'b0}};
            gain_latch_reg   <= 1'b0;
            acc_bin_reg      <= BIN_TOP;
            capture_bin_reg  <= {BIN_W{1'b0}};
            back_reg         <= BACK_IDLE;
            back_path_reg    <= {PATH_W{1'b0}};
            back_convert_reg <= 1'b0;
            back_bin_reg     <= BIN_TOP;
            last_solve_reg   <= {PATH_W{1'b0}};
            cap_abort_reg    <= 1'b0;
            align_abort_reg  <= 1'b0;
            acc_abort_reg    <= 1'b0;
            sol_abort_reg    <= 1'b0;
            job_gain_reg     <= {GAIN_W{1'b0}};
        end else begin
            front_reg        <= front_next;
            front_path_reg   <= front_path_next;
            gain_latch_reg   <= gain_latch_next;
            acc_bin_reg      <= acc_bin_next;
            capture_bin_reg  <= capture_bin_next;
            back_reg         <= back_next;
            back_path_reg    <= back_path_next;
            back_convert_reg <= back_convert_next;
            back_bin_reg     <= back_bin_next;
            last_solve_reg   <= last_solve_next;
            cap_abort_reg    <= cap_abort_next;
            align_abort_reg  <= align_abort_next;
            acc_abort_reg    <= acc_abort_next;
            sol_abort_reg    <= sol_abort_next;
            job_gain_reg     <= job_gain_next;
        end
    end

    // The next job takes the back path at the boundary, while an overrun solve
    // is aborted one clock later, so the path of the load strobes is held while
    // the solver is busy.
    always @(posedge clk) begin
        if (!rst_n) begin
            solve_path_reg <= {PATH_W{1'b0}};
        end else if (sol_start) begin
            solve_path_reg <= back_path_reg;
        end
    end

    // ------------------------------------------------------------------------
    // Unit controls
    // ------------------------------------------------------------------------
    // A start waits until an aborted unit has gone idle
    assign cap_start        = (front_reg == FRONT_DISPATCHED) && (front_kind != KIND_CONVERT) &&
        !stage_end && !cap_busy && !align_busy && !acc_busy && !front_abort;
    assign cap_path = front_path_reg;
    assign cap_abort = cap_abort_reg;

    // An alignment cut by the boundary stops in clock 0, so its held delay
    // decision never falls in the next slot.
    assign align_start = (front_reg == FRONT_ALIGN_GO) && !stage_end;
    assign align_abort = align_abort_reg || (stage_end && (front_reg == FRONT_ALIGN));
    assign align_gain_ref = job_gain_reg;
    assign align_gain_latch = gain_latch_reg;

    assign acc_start = (front_reg == FRONT_ACC_GO) && !stage_end;
    assign acc_abort = acc_abort_reg;
    assign acc_bin = acc_bin_reg;

    assign sol_start = (back_reg == BACK_GO) && !stage_end && !sol_busy && !sol_abort_reg;
    assign sol_mode = back_convert_reg;
    assign sol_path = sol_busy ? solve_path_reg : back_path_reg;
    assign sol_bin = back_bin_reg;
    assign sol_abort = sol_abort_reg;

    // The gain latches in the clock the alignment ends, and only over a
    // GAIN_REF that still holds 0. A software write of the same clock wins
    // in the register file.
    generate
        for (path = 0; path < NUM_PATHS; path = path + 1) begin : g_gain
            assign gain_ref_wr[path] = nmse_event && gain_latch_reg && front_sel[path] &&
                !clear && (gain_ref[GAIN_W*path+:GAIN_W] == {GAIN_W{1'b0}});
        end
    endgenerate

    assign gain_ref_wdata = align_gain_out;

    // ------------------------------------------------------------------------
    // Status
    // ------------------------------------------------------------------------
    wire back_active;

    assign back_active = (back_reg == BACK_WAIT) || (back_reg == BACK_GO) ||
        (back_reg == BACK_SOLVE);

    assign eng_status = {
        {ENG_PAD_W{1'b0}},
        capture_bin_reg,
        last_solve_reg,
        back_active,
        back_path_reg,
        front_active,
        front_path_reg
    };
    assign slot_index = slot_index_reg;

    // The basis count and the job phases are for the bound checker and status
    /* verilator lint_off UNUSEDSIGNAL */
    wire unused_inputs;
    assign unused_inputs = ^{num_basis, in_front, in_back, quarantined};
    /* verilator lint_on UNUSEDSIGNAL */

endmodule
