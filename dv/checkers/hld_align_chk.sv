// ============================================================================
// hld_align_chk.sv : alignment buffer access and handshake checker
// ============================================================================

`include "hld_defs.vh"

module hld_align_chk (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic start,
    input logic abort,
    input logic busy,
    input logic done,

    input logic [                  3:0] buf_en,
    input logic [                  3:0] buf_wr,
    // only the observed slots are decoded
    // verilator lint_off UNUSEDSIGNAL
    input logic [4*`HLD_BUF_ADDR_W-1:0] buf_addr,
    // verilator lint_on UNUSEDSIGNAL

    // held loop delay
    input logic [            `HLD_PATH_SEL_W-1:0] path,
    input logic [ `HLD_NUM_PATHS*`HLD_MODE_W-1:0] mode,
    input logic [             `HLD_NUM_PATHS-1:0] quarantine_clear,
    input logic                                   update,
    input logic [                 `HLD_LAG_W-1:0] peak_lag,
    input logic [               `HLD_DELAY_W-1:0] estimate,
    input logic [               `HLD_DELAY_W-1:0] delay_used,
    input logic [`HLD_NUM_PATHS*`HLD_DELAY_W-1:0] held_delays,
    input logic [             `HLD_NUM_PATHS-1:0] held
);

    localparam ADDR_W = `HLD_BUF_ADDR_W;
    localparam INDEX_W = ADDR_W + 1;
    localparam [INDEX_W-1:0] ALIGN_LEN = `HLD_ALIGN_LEN;
    localparam NUM_PATHS = `HLD_NUM_PATHS;
    localparam MODE_W = `HLD_MODE_W;
    localparam DELAY_W = `HLD_DELAY_W;

    // clocks after the start, the specification, section 6.3
    localparam int DECIDE_CLOCK = 5445;
    localparam int DONE_CLOCK = 13620;

    // ------------------------------------------------------------------------
    // Job shadow
    // ------------------------------------------------------------------------

    // A job runs from an accepted start to its done, abort or clear
    logic job_reg;

    always_ff @(posedge clk) begin
        if (!rst_n || clear) begin
            job_reg <= 1'b0;
        end else if (start && !busy) begin
            job_reg <= 1'b1;
        end else if (done || (abort && busy)) begin
            job_reg <= 1'b0;
        end
    end

    // clocks since the accepted start
    int elapsed;

    always_ff @(posedge clk) begin
        if (!rst_n || clear) begin
            elapsed <= 0;
        end else if (start && !busy) begin
            elapsed <= 1;
        end else if (job_reg && elapsed <= DONE_CLOCK) begin
            elapsed <= elapsed + 1;
        end
    end

    // ------------------------------------------------------------------------
    // Observed samples read and written in the current job
    // ------------------------------------------------------------------------

    logic [ ADDR_W-1:0] obs0_addr;
    logic [ ADDR_W-1:0] obs1_addr;
    logic [INDEX_W-1:0] obs0_index;
    logic [INDEX_W-1:0] obs1_index;
    logic               obs0_read;
    logic               obs1_read;
    logic               obs0_write;
    logic               obs1_write;

    assign obs0_addr  = buf_addr[2*ADDR_W+:ADDR_W];
    assign obs1_addr  = buf_addr[3*ADDR_W+:ADDR_W];
    assign obs0_index = {obs0_addr, 1'b0};
    assign obs1_index = {obs1_addr, 1'b1};
    assign obs0_read  = buf_en[2] && !buf_wr[2];
    assign obs1_read  = buf_en[3] && !buf_wr[3];
    assign obs0_write = buf_en[2] && buf_wr[2];
    assign obs1_write = buf_en[3] && buf_wr[3];

    // highest observed sample written since the start
    logic               written_reg;
    logic [INDEX_W-1:0] written_max_reg;
    logic [INDEX_W-1:0] write_max;

    always_comb begin
        write_max = written_max_reg;
        if (obs0_write && (!written_reg || obs0_index > write_max)) begin
            write_max = obs0_index;
        end
        if (obs1_write && (!written_reg || obs1_index > write_max)) begin
            write_max = obs1_index;
        end
    end

    always_ff @(posedge clk) begin
        if (!rst_n || clear || (start && !busy)) begin
            written_reg     <= 1'b0;
            written_max_reg <= '0;
        end else if (obs0_write || obs1_write) begin
            written_reg     <= 1'b1;
            written_max_reg <= write_max;
        end
    end

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------

    access_only_while_busy :
    assert property (@(posedge clk) disable iff (!rst_n) (buf_en != 4'b0000) |-> busy)
    else $error("hld_align_chk: buffer access while not busy");

    done_only_after_start :
    assert property (@(posedge clk) disable iff (!rst_n) done |-> job_reg)
    else $error("hld_align_chk: done without a started job");

    done_not_busy :
    assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy)
    else $error("hld_align_chk: done while busy");

    done_in_fixed_clock :
    assert property (@(posedge clk) disable iff (!rst_n) done |-> (elapsed == DONE_CLOCK))
    else $error("hld_align_chk: done %0d clocks after the start, not %0d", elapsed, DONE_CLOCK);

    done_when_due :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
        job_reg && (elapsed == DONE_CLOCK) |-> done)
    else $error("hld_align_chk: no done %0d clocks after the start", DONE_CLOCK);

    decision_in_fixed_clock :
    assert property (@(posedge clk) disable iff (!rst_n) update |-> (elapsed == DECIDE_CLOCK))
    else
        $error(
            "hld_align_chk: held delay decision %0d clocks after the start, not %0d",
            elapsed,
            DECIDE_CLOCK
        );

    transmit_never_written :
    assert property (@(posedge clk) disable iff (!rst_n) (buf_wr[1:0] == 2'b00))
    else $error("hld_align_chk: write to a transmit buffer");

    write_needs_enable :
    assert property (@(posedge clk) disable iff (!rst_n) ((buf_wr & ~buf_en) == 4'b0000))
    else $error("hld_align_chk: write strobe without enable");

    write_inside_error_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!obs0_write || obs0_index < ALIGN_LEN) && (!obs1_write || obs1_index < ALIGN_LEN))
    else $error("hld_align_chk: write above the error range");

    read_after_write_never :
    assert property (@(posedge clk) disable iff (!rst_n)
        written_reg |-> (!obs0_read || obs0_index > written_max_reg) &&
                        (!obs1_read || obs1_index > written_max_reg))
    else $error("hld_align_chk: observed word read after it was written");

    // ------------------------------------------------------------------------
    // Held delay
    // ------------------------------------------------------------------------

    logic [ NUM_PATHS*MODE_W-1:0] mode_last;
    logic [NUM_PATHS*DELAY_W-1:0] delays_last;
    logic [        NUM_PATHS-1:0] held_last;
    logic                         clear_last;
    logic                         run_last;
    logic [        NUM_PATHS-1:0] change_last;
    logic [        NUM_PATHS-1:0] quarantine_last;
    logic [        NUM_PATHS-1:0] mode_change;
    logic [          DELAY_W-1:0] path_delay;
    logic                         path_held;
    logic                         in_window;
    int                           held_lag;

    // After a reset of one clock the values of the last clock are those
    // from before the reset, so nothing is compared with them.
    always_ff @(posedge clk) begin
        run_last    <= rst_n;
        mode_last   <= mode;
        delays_last <= held_delays;
        held_last   <= held;
        clear_last  <= clear;
    end

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            change_last     <= '0;
            quarantine_last <= '0;
        end else begin
            change_last     <= mode_change;
            quarantine_last <= quarantine_clear;
        end
    end

    for (genvar p = 0; p < NUM_PATHS; p++) begin : g_change
        assign mode_change[p] = run_last && (mode[p*MODE_W+:MODE_W] != mode_last[p*MODE_W+:MODE_W]);
    end

    assign path_delay = held_delays[path*DELAY_W+:DELAY_W];
    assign path_held  = held[path];
    assign held_lag   = (int'(path_delay) + 16) / 32;
    assign in_window  = (int'(peak_lag) - held_lag <= 1) && (held_lag - int'(peak_lag) <= 1);

    // decision of the last clock
    logic                       decided;
    logic                       acquired;
    logic                       kept;
    logic [`HLD_PATH_SEL_W-1:0] decided_path;
    logic [        DELAY_W-1:0] decided_delay;
    logic [        DELAY_W-1:0] decided_estimate;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            decided  <= 1'b0;
            acquired <= 1'b0;
            kept     <= 1'b0;
        end else begin
            decided  <= update;
            acquired <= update && !(path_held && in_window) && !clear;
            kept     <= update && path_held && in_window && !clear;
        end
        decided_path     <= path;
        decided_delay    <= path_delay;
        decided_estimate <= estimate;
    end

    logic [  DELAY_W-1:0] decided_now;
    logic [NUM_PATHS-1:0] acquired_path;

    assign decided_now   = held_delays[decided_path*DELAY_W+:DELAY_W];
    assign acquired_path = acquired ? (NUM_PATHS'(1) << decided_path) : '0;

    held_delay_used :
    assert property (@(posedge clk) disable iff (!rst_n)
        update && path_held && in_window |-> (delay_used == path_delay))
    else $error("hld_align_chk: held delay not used inside its window");

    estimate_used :
    assert property (@(posedge clk) disable iff (!rst_n)
        update && !(path_held && in_window) |-> (delay_used == estimate))
    else $error("hld_align_chk: estimate not used without a held delay in the window");

    // A clear in the write clock acts after the capture's write
    estimate_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        acquired |-> (held[decided_path] || quarantine_clear[decided_path] ||
                      mode_change[decided_path]) && (decided_now == decided_estimate))
    else $error("hld_align_chk: estimate not taken as the held delay");

    held_delay_kept :
    assert property (@(posedge clk) disable iff (!rst_n) kept |-> (decided_now == decided_delay))
    else $error("hld_align_chk: held delay changed inside its window");

    // Every clear shows in its own clock, and only a capture sets the flag
    // again in the clock after it.
    reset_clears_all :
    assert property (@(posedge clk) disable iff (!rst_n)
        clear |-> (held == '0) && (held_delays == '0))
    else $error("hld_align_chk: engine reset left a held delay");

    quarantine_clear_clears :
    assert property (@(posedge clk) disable iff (!rst_n) (held & quarantine_clear) == '0)
    else $error("hld_align_chk: QUARANTINE_CLEAR left HELD set");

    mode_change_clears :
    assert property (@(posedge clk) disable iff (!rst_n) (held & mode_change) == '0)
    else $error("hld_align_chk: a mode change left HELD set");

    cleared_stays_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        (held & (quarantine_last | change_last) & ~acquired_path) == '0)
    else $error("hld_align_chk: HELD set again after a clear without a capture");

    for (genvar p = 0; p < NUM_PATHS; p++) begin : g_path
        held_set_by_update :
        assert property (@(posedge clk) disable iff (!rst_n)
            held[p] && !held_last[p] |-> decided && (decided_path == p))
        else $error("hld_align_chk: HELD set without a capture of the path");

        delay_set_by_update :
        assert property (@(posedge clk) disable iff (!rst_n)
            (held_delays[p*DELAY_W+:DELAY_W] != delays_last[p*DELAY_W+:DELAY_W]) &&
                run_last && !clear && !clear_last
                |-> decided && (decided_path == p))
        else $error("hld_align_chk: held delay changed without a capture of the path");
    end

endmodule

// The engine timing checker shares the file with the alignment checker
/* verilator lint_off DECLFILENAME */

// ----------------------------------------------------------------------------
// Engine job timing
// ----------------------------------------------------------------------------
module hld_eng_timing_chk (
    input logic clk,
    input logic rst_n,
    input logic engine_reset,

    input logic                                  cap_done,
    input logic                                  align_start,
    input logic                                  align_done,
    input logic                                  acc_start,
    input logic                                  acc_abort,
    input logic                                  acc_done,
    input logic [          `HLD_NUM_BASIS_W-1:0] num_basis,
    input logic [            `HLD_NUM_PATHS-1:0] gain_ref_wr,
    input logic [`HLD_NUM_PATHS*`HLD_GAIN_W-1:0] gain_ref
);

    localparam int NUM_PATHS = `HLD_NUM_PATHS;
    localparam int GAIN_W = `HLD_GAIN_W;

    // Accumulation clocks from its start to its done, C(N) - 2 of the
    // specification, section 6.3
    localparam int ACC_CLOCKS[33] = '{
        4020,
        11960,
        11960,
        19900,
        19910,
        31852,
        27840,
        39788,
        35778,
        47724,
        47724,
        51652,
        55666,
        63598,
        63596,
        71532,
        71534,
        79474,
        79480,
        91424,
        87404,
        95350,
        99360,
        103284,
        107296,
        111226,
        115236,
        123168,
        123168,
        127102,
        127100,
        135036,
        140718
    };

    // ------------------------------------------------------------------------
    // Hand-overs between the units
    // ------------------------------------------------------------------------
    align_start_after_capture :
    assert property (@(posedge clk) disable iff (!rst_n || engine_reset) align_start |-> $past(
        cap_done
    ))
    else $error("hld_eng_timing_chk: alignment started but not the clock after a capture end");

    acc_start_after_alignment :
    assert property (@(posedge clk) disable iff (!rst_n || engine_reset) acc_start |-> $past(
        align_done, 2
    ))
    else $error("hld_eng_timing_chk: accumulation started but not two clocks after the alignment");

    // ------------------------------------------------------------------------
    // Accumulation length
    // ------------------------------------------------------------------------
    // A basis count written during the accumulation leaves its length open.
    logic                        acc_running;
    logic                        acc_basis_kept;
    int                          acc_elapsed;
    logic [`HLD_NUM_BASIS_W-1:0] acc_basis;

    always_ff @(posedge clk) begin
        if (!rst_n || engine_reset) begin
            acc_running    <= 1'b0;
            acc_basis_kept <= 1'b0;
            acc_elapsed    <= 0;
            acc_basis      <= '0;
        end else if (acc_start) begin
            acc_running    <= 1'b1;
            acc_basis_kept <= 1'b1;
            acc_elapsed    <= 1;
            acc_basis      <= num_basis;
        end else if (acc_running) begin
            if (acc_done || acc_abort) acc_running <= 1'b0;
            if (num_basis != acc_basis) acc_basis_kept <= 1'b0;
            acc_elapsed <= acc_elapsed + 1;
        end
    end

    acc_done_in_fixed_clock :
    assert property (@(posedge clk) disable iff (!rst_n || engine_reset)
        acc_done && acc_running && acc_basis_kept && (acc_basis <= 32)
            |-> (acc_elapsed == ACC_CLOCKS[acc_basis]))
    else
        $error(
            "hld_eng_timing_chk: accumulation of %0d basis functions took %0d clocks, not %0d",
            acc_basis,
            acc_elapsed,
            ACC_CLOCKS[acc_basis]
        );

    // ------------------------------------------------------------------------
    // Gain latch
    // ------------------------------------------------------------------------
    for (genvar p = 0; p < NUM_PATHS; p++) begin : g_latch
        latch_at_alignment_end :
        assert property (@(posedge clk) disable iff (!rst_n)
            gain_ref_wr[p] |-> align_done && !engine_reset)
        else $error("hld_eng_timing_chk: gain latch of path %0d outside an alignment end", p);

        latch_over_zero :
        assert property (@(posedge clk) disable iff (!rst_n)
            gain_ref_wr[p] |-> (gain_ref[p*GAIN_W+:GAIN_W] == '0))
        else $error("hld_eng_timing_chk: gain latch of path %0d over a non-zero GAIN_REF", p);
    end

endmodule

/* verilator lint_on DECLFILENAME */

bind hld_eng_align hld_align_chk u_hld_align_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .clear           (clear),
    .start           (start),
    .abort           (abort),
    .busy            (busy),
    .done            (done),
    .buf_en          (buf_en),
    .buf_wr          (buf_wr),
    .buf_addr        (buf_addr),
    .path            (job_path),
    .mode            (mode),
    .quarantine_clear(quarantine_clear),
    .update          (hold_update),
    .peak_lag        (peak_lag),
    .estimate        (delay),
    .delay_used      (delay_used),
    .held_delays     (held_delays),
    .held            (held)
);

bind hld_engine hld_eng_timing_chk u_hld_eng_timing_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .engine_reset(engine_reset),
    .cap_done    (cap_done),
    .align_start (align_start),
    .align_done  (align_done),
    .acc_start   (acc_start),
    .acc_abort   (acc_abort),
    .acc_done    (acc_done),
    .num_basis   (front_num_basis),
    .gain_ref_wr (gain_ref_wr),
    .gain_ref    (gain_ref)
);
