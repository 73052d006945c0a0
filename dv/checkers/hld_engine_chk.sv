// ============================================================================
// hld_engine_chk.sv : adaptation engine and capture checkers
// ============================================================================

`include "hld_defs.vh"

// ----------------------------------------------------------------------------
// Engine
// ----------------------------------------------------------------------------
module hld_engine_chk (
    input logic clk,
    input logic rst_n,
    input logic engine_reset,

    // buffer users
    input logic       cap_busy,
    input logic [3:0] cap_buf_en,
    input logic       align_busy,
    input logic [3:0] align_buf_en,
    input logic       acc_busy,
    input logic [3:0] acc_buf_en,

    // capture
    input logic                       cap_start,
    input logic                       cap_abort,
    input logic [`HLD_PATH_SEL_W-1:0] cap_path,
    input logic [ `HLD_NUM_PATHS-1:0] holding,
    input logic                       cap_window,
    input logic                       cap_window_armed,
    input logic [`HLD_PATH_SEL_W-1:0] obs_path_sel,
    input logic [ `HLD_NUM_PATHS-1:0] sw_swap_req,

    // load ports
    input logic [`HLD_NUM_PATHS-1:0] engine_owns,
    input logic [`HLD_NUM_PATHS-1:0] dpd_write_blocked,
    input logic [`HLD_NUM_PATHS-1:0] eng_term_wr,
    input logic [`HLD_NUM_PATHS-1:0] eng_lut_wr,

    // swaps and ownership
    input logic [`HLD_NUM_PATHS-1:0] arm_req,
    input logic [`HLD_NUM_PATHS-1:0] path_swap_req,
    input logic [`HLD_NUM_PATHS-1:0] swap_armed,
    input logic [`HLD_NUM_PATHS-1:0] ev_swap_done
);

    localparam int NUM_PATHS = `HLD_NUM_PATHS;

    // ------------------------------------------------------------------------
    // Capture buffers
    // ------------------------------------------------------------------------
    a_one_buffer_user :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0({cap_busy, align_busy, acc_busy}))
    else $error("hld_engine_chk: more than one unit busy on the capture buffers");

    a_cap_buffer_busy :
    assert property (@(posedge clk) disable iff (!rst_n) |cap_buf_en |-> cap_busy)
    else $error("hld_engine_chk: capture drives the buffers while not busy");

    a_align_buffer_busy :
    assert property (@(posedge clk) disable iff (!rst_n) |align_buf_en |-> align_busy)
    else $error("hld_engine_chk: alignment drives the buffers while not busy");

    a_acc_buffer_busy :
    assert property (@(posedge clk) disable iff (!rst_n) |acc_buf_en |-> acc_busy)
    else $error("hld_engine_chk: accumulator drives the buffers while not busy");

    // ------------------------------------------------------------------------
    // Load strobes
    // ------------------------------------------------------------------------
    a_load_one_path :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(eng_term_wr | eng_lut_wr))
    else $error("hld_engine_chk: load strobes on more than one path");

    a_load_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        |(eng_term_wr | eng_lut_wr) |-> ((eng_term_wr | eng_lut_wr) & ~engine_owns) == '0)
    else $error("hld_engine_chk: load strobe to a path the engine does not own");

    a_load_unblocked :
    assert property (@(posedge clk) disable iff (!rst_n)
        |(eng_term_wr | eng_lut_wr) |-> ((eng_term_wr | eng_lut_wr) & dpd_write_blocked) == '0)
    else $error("hld_engine_chk: load strobe while the inactive bank is blocked");

    // ------------------------------------------------------------------------
    // Owner of each swap
    // ------------------------------------------------------------------------
    // The owner that armed a swap is kept from the clock its request reaches
    // the path. A swap that was armed when the engine reset began may be
    // taken in OFF, so it is not checked.
    logic [NUM_PATHS-1:0] armed_by_engine;
    logic [NUM_PATHS-1:0] armed_in_reset;
    logic [NUM_PATHS-1:0] owns_at_take;
    logic [NUM_PATHS-1:0] swap_reach;

    assign swap_reach = path_swap_req & ~swap_armed;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            armed_by_engine <= '0;
            armed_in_reset  <= '0;
            owns_at_take    <= '0;
        end else begin
            owns_at_take <= engine_owns;
            for (int p = 0; p < NUM_PATHS; p++) begin
                if (swap_reach[p]) begin
                    armed_by_engine[p] <= arm_req[p];
                    armed_in_reset[p]  <= engine_reset;
                end else if (engine_reset) begin
                    armed_in_reset[p] <= 1'b1;
                end
            end
        end
    end

    for (genvar p = 0; p < NUM_PATHS; p++) begin : g_owner
        a_swap_by_owner :
        assert property (@(posedge clk) disable iff (!rst_n)
            ev_swap_done[p] && !armed_in_reset[p] |-> armed_by_engine[p] == owns_at_take[p])
        else
            $error(
                "hld_engine_chk: path %0d took a swap armed by the %s outside its mode",
                p,
                armed_by_engine[p] ? "engine" : "software"
            );
    end

    // ------------------------------------------------------------------------
    // Observation select and capture
    // ------------------------------------------------------------------------
    logic run_reg;

    always_ff @(posedge clk) run_reg <= rst_n;

    a_select_at_start :
    assert property (@(posedge clk) disable iff (!rst_n) run_reg && $changed(
        obs_path_sel
    ) |-> $past(
        cap_start || engine_reset
    ) || engine_reset)
    else $error("hld_engine_chk: obs_path_sel changed outside a capture start");

    a_start_idle :
    assert property (@(posedge clk) disable iff (!rst_n || engine_reset)
        cap_start |-> !cap_busy || cap_abort)
    else $error("hld_engine_chk: capture started while busy");

    a_holding_path :
    assert property (@(posedge clk) disable iff (!rst_n || engine_reset)
        holding == (cap_busy ? (`HLD_NUM_PATHS'(1) << obs_path_sel) : '0))
    else $error("hld_engine_chk: holding is not the capture path while busy");

    a_no_swap_in_window :
    assert property (@(posedge clk) disable iff (!rst_n) cap_window |-> !cap_window_armed)
    else $error("hld_engine_chk: swap armed on path %0d inside its capture window", cap_path);

    // SWAP_REQ within one clock of a capture start, the clock the window opens
    logic                      window_q;
    logic                      opened_q;
    logic [`HLD_NUM_PATHS-1:0] sw_swap_req_q;
    logic                      opened;

    assign opened = cap_window && !window_q;

    always_ff @(posedge clk) begin
        if (!rst_n || engine_reset) begin
            window_q      <= 1'b0;
            opened_q      <= 1'b0;
            sw_swap_req_q <= '0;
        end else begin
            window_q      <= cap_window;
            opened_q      <= opened;
            sw_swap_req_q <= sw_swap_req;
        end
    end

    c_swap_req_at_capture_start :
    cover property (@(posedge clk) disable iff (!rst_n || engine_reset)
        (opened && (sw_swap_req | sw_swap_req_q) != '0) || (opened_q && sw_swap_req != '0));

endmodule

// The register and capture checkers share the file of the engine checker
/* verilator lint_off DECLFILENAME */

// ----------------------------------------------------------------------------
// Engine registers
// ----------------------------------------------------------------------------
module hld_eng_regs_chk (
    input logic clk,
    input logic rst_n,

    input logic                      reg_wr,
    input logic [               7:0] reg_wr_page,
    input logic                      reg_wr_error,
    input logic [`HLD_NUM_PATHS-1:0] engine_owns_next
);

    // The starting-vector window of path p is page 4 + p, and the owner after
    // the mode step alone decides a write to it.
    logic                       start_write;
    logic [`HLD_PATH_SEL_W-1:0] start_path;

    assign start_write = reg_wr && (reg_wr_page[7:2] == 6'b000001);
    assign start_path  = reg_wr_page[1:0];

    a_store_write_new_mode :
    assert property (@(posedge clk) disable iff (!rst_n)
        start_write |-> reg_wr_error == engine_owns_next[start_path])
    else
        $error(
            "hld_eng_regs_chk: store write of path %0d answered %0d with the new owner %0d",
            start_path,
            reg_wr_error,
            engine_owns_next[start_path]
        );

endmodule

// ----------------------------------------------------------------------------
// Capture
// ----------------------------------------------------------------------------
module hld_eng_capture_chk (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                      start,
    input logic                      abort,
    input logic                      busy,
    input logic                      done,
    input logic [`HLD_OUTCOME_W-1:0] result,
    input logic                      running,
    input logic                      gap,
    input logic                      tx_gap,
    input logic                      obs_gap,
    input logic                      tx_seg_end,
    input logic                      obs_seg_end,
    input logic                      final_beat,
    input logic                      tx_low,
    input logic                      obs_low,
    input logic                      obs_saturated,
    input logic [               3:0] buf_en,
    input logic [               3:0] buf_wr,
    input logic                      window,
    input logic                      tx_open,
    input logic [              10:0] tx_addr,
    input logic [              10:0] obs_addr
);

    a_write_only :
    assert property (@(posedge clk) disable iff (!rst_n) buf_wr == buf_en)
    else $error("hld_eng_capture_chk: capture issued a buffer read");

    a_write_busy :
    assert property (@(posedge clk) disable iff (!rst_n) |buf_en |-> busy)
    else $error("hld_eng_capture_chk: buffer write while not busy");

    // clocks since the last abort, the drained result can meet the next start
    logic [2:0] since_abort;

    always_ff @(posedge clk) begin
        if (!rst_n || clear) since_abort <= 3'd7;
        else if (abort) since_abort <= 3'd0;
        else if (since_abort != 3'd7) since_abort <= since_abort + 3'd1;
    end

    a_done_ends :
    assert property (@(posedge clk) disable iff (!rst_n) done && (since_abort > 3'd5) |-> !busy)
    else $error("hld_eng_capture_chk: done while still busy");

    a_done_result :
    assert property (@(posedge clk) disable iff (!rst_n) done |-> result inside {
        `HLD_OUT_NONE,
        `HLD_OUT_CAPTURE_GAP,
        `HLD_OUT_FEEDBACK,
        `HLD_OUT_SATURATION,
    `HLD_OUT_NO_SIGNAL
    })
    else $error("hld_eng_capture_chk: result %0d is not a capture outcome", result);

    a_abort :
    assert property (@(posedge clk) disable iff (!rst_n || clear) abort && !start |=> !busy)
    else $error("hld_eng_capture_chk: abort did not end the capture at once");

    // A gap seen before the abort clock lies in the slot, so it must end the
    // job with a fault and never be lost to the overrun abort.
    a_gap_reported :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        running && gap && !abort && !start |-> ##[1:7] done && (result != `HLD_OUT_NONE))
    else $error("hld_eng_capture_chk: gap inside the slot not reported");

    a_clear :
    assert property (@(posedge clk) disable iff (!rst_n) clear |=> !busy && !done && !window)
    else $error("hld_eng_capture_chk: engine reset left the capture running");

    // ------------------------------------------------------------------------
    // First event in time
    // ------------------------------------------------------------------------
    // Every beat event is kept with the clock it was taken in, and a segment
    // end gets its verdict SEG_LATENCY clocks later. The first event of a
    // capture, which the abort clock and later clocks never give, must be its
    // result in the clock after its verdict, and no other fault is reported.
    localparam int SEG_LATENCY = 5;
    localparam int OUTCOME_W = `HLD_OUTCOME_W;

    logic [SEG_LATENCY:1] hist_tx_gap;
    logic [SEG_LATENCY:1] hist_obs_gap;
    logic [SEG_LATENCY:1] hist_tx_seg;
    logic [SEG_LATENCY:1] hist_obs_seg;
    logic [SEG_LATENCY:1] hist_final;
    logic [SEG_LATENCY:1] hist_tag;
    logic                 tag;
    logic [          1:0] closed;
    logic                 taken;
    logic                 decided;
    logic [OUTCOME_W-1:0] decided_kind;
    logic                 first_due;
    logic [OUTCOME_W-1:0] first_kind;

    assign taken = !abort;

    // Events of one clock rank as capture gap, no signal, feedback loss, saturation
    always_comb begin
        decided      = 1'b1;
        decided_kind = `HLD_OUT_NONE;
        if (hist_tx_gap[SEG_LATENCY]) decided_kind = `HLD_OUT_CAPTURE_GAP;
        else if (hist_tx_seg[SEG_LATENCY] && tx_low) decided_kind = `HLD_OUT_NO_SIGNAL;
        else if (hist_obs_gap[SEG_LATENCY] || (hist_obs_seg[SEG_LATENCY] && obs_low))
            decided_kind = `HLD_OUT_FEEDBACK;
        else if (hist_obs_seg[SEG_LATENCY] && obs_saturated) decided_kind = `HLD_OUT_SATURATION;
        else if (!hist_final[SEG_LATENCY]) decided = 1'b0;
    end

    assign first_due  = decided && !closed[hist_tag[SEG_LATENCY]];
    assign first_kind = decided_kind;

    always_ff @(posedge clk) begin
        if (!rst_n || clear) begin
            hist_tx_gap  <= '0;
            hist_obs_gap <= '0;
            hist_tx_seg  <= '0;
            hist_obs_seg <= '0;
            hist_final   <= '0;
            hist_tag     <= '0;
            tag          <= 1'b0;
            closed       <= 2'b11;
        end else begin
            hist_tx_gap  <= {hist_tx_gap[SEG_LATENCY-1:1], tx_gap && taken};
            hist_obs_gap <= {hist_obs_gap[SEG_LATENCY-1:1], obs_gap && taken};
            hist_tx_seg  <= {hist_tx_seg[SEG_LATENCY-1:1], tx_seg_end && taken};
            hist_obs_seg <= {hist_obs_seg[SEG_LATENCY-1:1], obs_seg_end && taken};
            hist_final   <= {hist_final[SEG_LATENCY-1:1], final_beat && taken};
            hist_tag     <= {hist_tag[SEG_LATENCY-1:1], tag};
            if (first_due) closed[hist_tag[SEG_LATENCY]] <= 1'b1;
            if (start) begin
                tag          <= !tag;
                closed[!tag] <= 1'b0;
            end
        end
    end

    a_first_event :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        first_due |=> done && (result == $past(
        first_kind
    )))
    else $error("hld_eng_capture_chk: first event of the capture not reported as its result");

    a_no_later_fault :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        done && (result != `HLD_OUT_NONE) |-> $past(
        first_due
    ))
    else $error("hld_eng_capture_chk: fault %0d reported that is not the first event", result);

    a_window_busy :
    assert property (@(posedge clk) disable iff (!rst_n) window |-> busy)
    else $error("hld_eng_capture_chk: capture window open while idle");

    a_tx_before_obs :
    assert property (@(posedge clk) disable iff (!rst_n) tx_open |-> tx_addr >= obs_addr)
    else $error("hld_eng_capture_chk: observed window ahead of the transmit window");

endmodule

// ----------------------------------------------------------------------------
// Job configuration and slot length
// ----------------------------------------------------------------------------
module hld_eng_config_chk #(
    parameter int COUNT_W = `HLD_SLOT_LEN_W
) (
    input logic clk,
    input logic rst_n,
    input logic engine_reset,

    // registers as written
    input logic [                               COUNT_W-1:0] slot_len,
    input logic [                      `HLD_NUM_BASIS_W-1:0] num_basis,
    input logic [       `HLD_MAX_BASIS*`HLD_BASIS_CFG_W-1:0] basis,
    input logic [`HLD_DPD_NUM_TERMS*`HLD_ENG_TERM_CFG_W-1:0] term_cfg,
    input logic [                             `HLD_MU_W-1:0] mu,
    input logic [                         `HLD_LAMBDA_W-1:0] lambda,
    input logic [                       `HLD_CORR_MIN_W-1:0] corr_min,
    input logic [                     `HLD_NMSE_LIMIT_W-1:0] nmse_margin,
    input logic [                     `HLD_NMSE_LIMIT_W-1:0] nmse_ceiling,
    input logic [                    `HLD_FAULT_LIMIT_W-1:0] fault_limit,

    // slot and job position
    input logic [        COUNT_W-1:0] count,
    input logic                       slot_wrap,
    input logic                       dispatch_valid,
    input logic [ `HLD_NUM_PATHS-1:0] job_take,
    input logic [`HLD_PATH_SEL_W-1:0] dispatch_path,
    input logic                       front_ready,
    input logic [ `HLD_NUM_PATHS-1:0] in_job,
    input logic                       nmse_event,

    // what the units see
    input logic                                              acc_busy,
    input logic [                      `HLD_NUM_BASIS_W-1:0] acc_num_basis,
    input logic [       `HLD_MAX_BASIS*`HLD_BASIS_CFG_W-1:0] acc_basis,
    input logic [`HLD_DPD_NUM_TERMS*`HLD_ENG_TERM_CFG_W-1:0] acc_term_cfg,
    input logic [                             `HLD_MU_W-1:0] acc_mu,
    input logic                                              align_start,
    input logic [                       `HLD_CORR_MIN_W-1:0] align_corr_min,
    input logic [                     `HLD_NMSE_LIMIT_W-1:0] judge_margin,
    input logic [                     `HLD_NMSE_LIMIT_W-1:0] judge_ceiling,
    input logic [     `HLD_NUM_PATHS*`HLD_FAULT_LIMIT_W-1:0] path_fault_limit,
    input logic                                              sol_busy,
    input logic                                              sol_abort,
    input logic [                       `HLD_PATH_SEL_W-1:0] sol_path,
    input logic [                      `HLD_NUM_BASIS_W-1:0] sol_num_basis,
    input logic [       `HLD_MAX_BASIS*`HLD_BASIS_CFG_W-1:0] sol_basis,
    input logic [`HLD_DPD_NUM_TERMS*`HLD_ENG_TERM_CFG_W-1:0] sol_term_cfg,
    input logic [                         `HLD_LAMBDA_W-1:0] sol_lambda,

    // last good vector of each path
    input logic [  `HLD_NUM_PATHS-1:0] good_slot,
    input logic [  `HLD_NUM_PATHS-1:0] good_valid,
    input logic [`HLD_NUM_PATHS*2-1:0] mode
);

    localparam int NUM_PATHS = `HLD_NUM_PATHS;
    localparam int LIMIT_W = `HLD_FAULT_LIMIT_W;

    typedef struct packed {
        logic [`HLD_PATH_SEL_W-1:0]                        path;
        logic [`HLD_NUM_BASIS_W-1:0]                       num_basis;
        logic [`HLD_MAX_BASIS*`HLD_BASIS_CFG_W-1:0]        basis;
        logic [`HLD_DPD_NUM_TERMS*`HLD_ENG_TERM_CFG_W-1:0] term_cfg;
        logic [`HLD_MU_W-1:0]                              mu;
        logic [`HLD_LAMBDA_W-1:0]                          lambda;
        logic [`HLD_CORR_MIN_W-1:0]                        corr_min;
        logic [`HLD_NMSE_LIMIT_W-1:0]                      margin;
        logic [`HLD_NMSE_LIMIT_W-1:0]                      ceiling;
    } job_config_t;

    typedef struct packed {
        logic [`HLD_PATH_SEL_W-1:0]                        path;
        logic [`HLD_NUM_BASIS_W-1:0]                       num_basis;
        logic [`HLD_MAX_BASIS*`HLD_BASIS_CFG_W-1:0]        basis;
        logic [`HLD_DPD_NUM_TERMS*`HLD_ENG_TERM_CFG_W-1:0] term_cfg;
        logic [`HLD_LAMBDA_W-1:0]                          lambda;
    } solve_config_t;

    // ------------------------------------------------------------------------
    // Values of clock 5 of the dispatch slot, carried to the solve slot
    // ------------------------------------------------------------------------
    job_config_t                           front_q;
    solve_config_t                         back_q;
    logic                                  taking;
    logic          [  `HLD_PATH_SEL_W-1:0] taking_path;
    logic          [NUM_PATHS*LIMIT_W-1:0] limit_q;
    logic          [        NUM_PATHS-1:0] limit_known;

    always_ff @(posedge clk) begin
        if (!rst_n || engine_reset) begin
            taking      <= 1'b0;
            taking_path <= '0;
            limit_known <= '0;
        end else begin
            taking      <= dispatch_valid;
            taking_path <= dispatch_path;
            if (taking) begin
                front_q <= '{
                    taking_path,
                    num_basis,
                    basis,
                    term_cfg,
                    mu,
                    lambda,
                    corr_min,
                    nmse_margin,
                    nmse_ceiling
                };
                limit_q[taking_path*LIMIT_W+:LIMIT_W] <= fault_limit;
                limit_known[taking_path] <= 1'b1;
            end
            if ((count == '0) && front_ready) begin
                back_q <= '{
                    front_q.path,
                    front_q.num_basis,
                    front_q.basis,
                    front_q.term_cfg,
                    front_q.lambda
                };
            end
        end
    end

    a_take_clock :
    assert property (@(posedge clk) disable iff (!rst_n || engine_reset)
        job_take == (taking ? NUM_PATHS'(1) << taking_path : '0) && (!taking || count == 5))
    else $error("hld_eng_config_chk: job configuration taken in clock %0d", count);

    a_acc_config :
    assert property (@(posedge clk) disable iff (!rst_n || engine_reset)
        acc_busy |-> acc_num_basis == front_q.num_basis && acc_basis == front_q.basis &&
        acc_term_cfg == front_q.term_cfg && acc_mu == front_q.mu)
    else
        $error(
            "hld_eng_config_chk: accumulation of path %0d without its job's configuration",
            front_q.path
        );

    a_align_config :
    assert property (@(posedge clk) disable iff (!rst_n || engine_reset)
        align_start |-> align_corr_min == front_q.corr_min)
    else
        $error(
            "hld_eng_config_chk: alignment of path %0d without its job's ENG_CORR_MIN", front_q.path
        );

    a_judge_config :
    assert property (@(posedge clk) disable iff (!rst_n || engine_reset)
        nmse_event |-> judge_margin == front_q.margin && judge_ceiling == front_q.ceiling)
    else
        $error(
            "hld_eng_config_chk: health judgement of path %0d without its job's limits",
            front_q.path
        );

    // An aborted solve runs into clock 1 on registered outputs only
    a_solve_config :
    assert property (@(posedge clk) disable iff (!rst_n || engine_reset)
        sol_busy && !sol_abort |-> sol_path == back_q.path && sol_num_basis == back_q.num_basis &&
        sol_basis == back_q.basis && sol_term_cfg == back_q.term_cfg &&
        sol_lambda == back_q.lambda)
    else $error("hld_eng_config_chk: solve of path %0d without its job's configuration", sol_path);

    genvar path;
    generate
        for (path = 0; path < NUM_PATHS; path++) begin : g_limit
            a_fault_limit :
            assert property (@(posedge clk) disable iff (!rst_n || engine_reset)
                in_job[path] && limit_known[path] && !(taking && taking_path == path) |->
                path_fault_limit[path*LIMIT_W+:LIMIT_W] == limit_q[path*LIMIT_W+:LIMIT_W])
            else $error("hld_eng_config_chk: job of path %0d without its ENG_FAULT_LIMIT", path);
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Last good vector outside ADAPT
    // ------------------------------------------------------------------------
    generate
        for (path = 0; path < NUM_PATHS; path++) begin : g_good
            a_good_kept :
            assert property (@(posedge clk) disable iff (!rst_n) $past(
                rst_n
            ) && $past(
                mode[2*path+:2]
            ) != 2'd2 |-> $stable(
                good_slot[path]
            ) && $stable(
                good_valid[path]
            ))
            else
                $error(
                    "hld_eng_config_chk: last good vector of path %0d changed outside ADAPT", path
                );
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Slot length of clock 0
    // ------------------------------------------------------------------------
    // Written out rather than taken from HLD_SLOT_LEN_MIN, so that a wrong
    // value in the shared header is caught.
    localparam logic [COUNT_W-1:0] LENGTH_MIN = COUNT_W'(64);

    logic [COUNT_W-1:0] length_q;
    logic [COUNT_W-1:0] length_now;

    // ENG_SLOT_LEN below the minimum makes a slot of the minimum
    assign length_now = (slot_len > LENGTH_MIN) ? slot_len : LENGTH_MIN;

    always_ff @(posedge clk) if (count == '0) length_q <= length_now;

    a_slot_first :
    assert property (@(posedge clk) disable iff (!rst_n || engine_reset) count == '0 |-> !slot_wrap)
    else $error("hld_eng_config_chk: slot of length %0d ended in clock 0", length_now);

    a_slot_last :
    assert property (@(posedge clk) disable iff (!rst_n || engine_reset)
        count != '0 |-> slot_wrap == (count == length_q - COUNT_W'(1)))
    else $error("hld_eng_config_chk: slot of length %0d ended in clock %0d", length_q, count);

endmodule

// ----------------------------------------------------------------------------
// Path state through the engine reset
// ----------------------------------------------------------------------------
module hld_eng_reset_chk (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic [`HLD_NUM_PATHS-1:0] good_slot,
    input logic [`HLD_NUM_PATHS-1:0] good_valid,
    input logic [`HLD_NUM_PATHS-1:0] arm_req
);

    localparam int NUM_PATHS = `HLD_NUM_PATHS;

    // A register written at the end of a reset clock shows at the sample
    // after the one that sees the reset, so the reset is taken one sample back.
    for (genvar p = 0; p < NUM_PATHS; p++) begin : g_good
        a_good_held_in_reset :
        assert property (@(posedge clk) disable iff (!rst_n)
            $past(rst_n) && $past(clear) |-> $stable(good_slot[p]) && $stable(good_valid[p]))
        else
            $error(
                "hld_eng_reset_chk: last good slot or valid flag of path %0d changed in an engine reset",
                p
            );
    end

    a_no_arm_in_reset :
    assert property (@(posedge clk) disable iff (!rst_n) clear |-> arm_req == '0)
    else $error("hld_eng_reset_chk: engine swap armed in an engine reset (paths 0b%b)", arm_req);

endmodule

/* verilator lint_on DECLFILENAME */

// ----------------------------------------------------------------------------
// Binds
// ----------------------------------------------------------------------------
bind hld_engine hld_engine_chk u_hld_engine_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .engine_reset     (engine_reset),
    .cap_busy         (cap_busy),
    .cap_buf_en       (cap_buf_en),
    .align_busy       (align_busy),
    .align_buf_en     (align_buf_en),
    .acc_busy         (acc_busy),
    .acc_buf_en       (acc_buf_en),
    .cap_start        (cap_start),
    .cap_abort        (cap_abort),
    .cap_path         (obs_path_sel),
    .holding          (holding),
    .cap_window       (u_capture.tx_open_reg | u_capture.obs_open_reg),
    .cap_window_armed (u_capture.tap_armed_reg),
    .obs_path_sel     (obs_path_sel),
    .sw_swap_req      (sw_swap_req),
    .engine_owns      (engine_owns),
    .dpd_write_blocked(dpd_write_blocked),
    .eng_term_wr      (eng_term_wr),
    .eng_lut_wr       (eng_lut_wr),
    .arm_req          (arm_req),
    .path_swap_req    (path_swap_req),
    .swap_armed       (swap_armed),
    .ev_swap_done     (ev_swap_done)
);

bind hld_eng_regs hld_eng_regs_chk u_hld_eng_regs_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .reg_wr          (reg_wr),
    .reg_wr_page     (reg_wr_addr[15:8]),
    .reg_wr_error    (reg_wr_error),
    .engine_owns_next(engine_owns_next)
);

bind hld_eng_capture hld_eng_capture_chk u_hld_eng_capture_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .clear   (clear),
    .start   (start),
    .abort   (abort),
    .busy    (busy),
    .done    (done),
    .result  (result),
    .running      (state_reg == STATE_RUN),
    .gap          (tx_gap | obs_gap),
    .tx_gap       (tx_gap),
    .obs_gap      (obs_gap),
    .tx_seg_end   (tx_write && (tx_addr_reg[SEG_ADDR_W-1:0] == SEG_LAST)),
    .obs_seg_end  (obs_write && (obs_addr_reg[SEG_ADDR_W-1:0] == SEG_LAST)),
    .final_beat   (final_beat),
    .tx_low       (tx_low),
    .obs_low      (obs_low),
    .obs_saturated(obs_saturated),
    .buf_en  (buf_en),
    .buf_wr  (buf_wr),
    .window  (tx_open_reg | obs_open_reg),
    .tx_open (tx_open_reg),
    .tx_addr (tx_addr_reg),
    .obs_addr(obs_addr_reg)
);

bind hld_engine hld_eng_config_chk u_hld_eng_config_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .engine_reset    (engine_reset),
    .slot_len        (u_regs.slot_len_reg),
    .num_basis       (u_regs.num_basis_reg),
    .basis           (u_regs.basis_reg),
    .term_cfg        (u_regs.term_reg),
    .mu              (u_regs.mu_reg),
    .lambda          (u_regs.lambda_reg),
    .corr_min        (u_regs.corr_min_reg),
    .nmse_margin     (u_regs.nmse_margin_reg),
    .nmse_ceiling    (u_regs.nmse_ceiling_reg),
    .fault_limit     (u_regs.fault_limit_reg),
    .count           (u_sched.count_reg),
    .slot_wrap       (u_sched.slot_wrap),
    .dispatch_valid  (u_sched.dispatch_valid),
    .job_take        (u_sched.job_take),
    .dispatch_path   (u_sched.chosen),
    .front_ready     (u_sched.front_reg == u_sched.FRONT_READY),
    .in_job          (u_sched.in_front | u_sched.in_back),
    .nmse_event      (u_sched.nmse_event),
    .acc_busy        (acc_busy),
    .acc_num_basis   (u_corr.num_basis),
    .acc_basis       (u_corr.basis),
    .acc_term_cfg    (u_corr.term_cfg),
    .acc_mu          (u_corr.mu),
    .align_start     (align_start),
    .align_corr_min  (u_align.corr_min),
    .judge_margin    (u_sched.nmse_margin),
    .judge_ceiling   (u_sched.nmse_ceiling),
    .path_fault_limit(u_sched.job_fault_limit),
    .sol_busy        (sol_busy),
    .sol_abort       (sol_abort),
    .sol_path        (sol_path),
    .sol_num_basis   (u_solver.num_basis),
    .sol_basis       (u_solver.basis),
    .sol_term_cfg    (u_solver.term_cfg),
    .sol_lambda      (u_solver.lambda),
    .good_slot       (u_sched.good_slot),
    .good_valid      (u_sched.good_valid),
    .mode            (mode)
);

bind hld_eng_sched hld_eng_reset_chk u_hld_eng_reset_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (clear),
    .good_slot (good_slot),
    .good_valid(good_valid),
    .arm_req   (arm_req)
);
