// ============================================================================
// hld_regs_chk.sv : register file and path register checks
// ============================================================================

`include "hld_defs.vh"

/* verilator lint_off DECLFILENAME */

// ----------------------------------------------------------------------------
// Register file
// ----------------------------------------------------------------------------
module hld_regs_chk (
    input logic clk,
    input logic rst_n,

    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic s_axil_rvalid,
    input logic s_axil_rready,

    input logic                      wr_en,
    input logic                      rd_start,
    input logic [`HLD_NUM_PATHS-1:0] path_reset,
    input logic                      engine_reset,
    input logic                      irq_clear_hit,
    input logic [`HLD_NUM_PATHS-1:0] ev_clip1,
    input logic [`HLD_NUM_PATHS-1:0] ev_clip2
);

    logic                      aw_handshake;
    logic                      w_handshake;
    logic                      ar_handshake;
    logic                      access;
    logic                      aw_held;
    logic                      w_held;
    logic                      ar_held;
    logic                      run;
    logic                      run_q;
    logic [`HLD_NUM_PATHS-1:0] path_reset_q;
    logic                      engine_reset_q;

    assign aw_handshake = s_axil_awvalid && s_axil_awready;
    assign w_handshake  = s_axil_wvalid && s_axil_wready;
    assign ar_handshake = s_axil_arvalid && s_axil_arready;
    assign access       = aw_handshake || w_handshake || ar_handshake;

    // the ports leave reset one clock after rst_n is sampled high
    always_ff @(posedge clk) begin
        run            <= rst_n;
        run_q          <= run;
        path_reset_q   <= path_reset;
        engine_reset_q <= engine_reset;
    end

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            aw_held <= 1'b0;
            w_held  <= 1'b0;
            ar_held <= 1'b0;
        end else begin
            if (aw_handshake) aw_held <= 1'b1;
            if (w_handshake) w_held <= 1'b1;
            if (s_axil_bvalid && s_axil_bready) begin
                aw_held <= 1'b0;
                w_held  <= 1'b0;
            end
            if (ar_handshake) ar_held <= 1'b1;
            if (s_axil_rvalid && s_axil_rready) ar_held <= 1'b0;
        end
    end

    // Write channel order
    c_write_address_first :
    cover property (@(posedge clk) disable iff (!rst_n) aw_handshake && !w_held && !w_handshake);

    c_write_data_first :
    cover property (@(posedge clk) disable iff (!rst_n) w_handshake && !aw_held && !aw_handshake);

    c_write_together :
    cover property (@(posedge clk) disable iff (!rst_n) aw_handshake && w_handshake);

    // Reads and writes meeting
    c_write_in_read :
    cover property (@(posedge clk) disable iff (!rst_n) wr_en && ar_held && !rd_start);

    c_read_at_write :
    cover property (@(posedge clk) disable iff (!rst_n) wr_en && rd_start);

    // Responses held
    c_bvalid_held :
    cover property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready);

    c_rvalid_held :
    cover property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready);

    // Access in the first clock after a reset
    c_access_after_rst_n :
    cover property (@(posedge clk) disable iff (!rst_n) run && !run_q && access);

    c_access_after_path_reset :
    cover property (@(posedge clk) disable iff (!rst_n || !run_q)
        ((path_reset_q & ~path_reset) != '0) && access);

    c_access_after_engine_reset :
    cover property (@(posedge clk) disable iff (!rst_n || !run_q)
        engine_reset_q && !engine_reset && access);

    // Events
    c_irq_clear_meets_event :
    cover property (@(posedge clk) disable iff (!rst_n) irq_clear_hit);

    c_stage1_pool_exhausted :
    cover property (@(posedge clk) disable iff (!rst_n) ev_clip1 != '0);

    c_stage2_pool_exhausted :
    cover property (@(posedge clk) disable iff (!rst_n) ev_clip2 != '0);

endmodule

// ----------------------------------------------------------------------------
// Path registers
// ----------------------------------------------------------------------------
module hld_path_regs_chk (
    input logic clk,
    input logic rst_n,

    input logic reset_write,
    input logic path_reset,
    input logic underflow_clear,
    input logic bank_write,
    input logic wr_error,
    input logic ev_underflow,
    input logic swap_armed,
    input logic dpd_write_blocked,
    input logic commit_pending,
    input logic commit_write,
    input logic shadow_write,

    // ownership and the bank write port
    input logic swap_write,
    input logic swap_busy,
    input logic swap_hold,
    input logic engine_owns,
    input logic engine_owns_next,
    input logic dpd_term_wr,
    input logic dpd_lut_wr
);

    logic drain;
    logic bank_strobe;
    logic bank_accept;
    logic bank_owed;
    logic pending_q;

    assign drain       = dpd_write_blocked && !swap_armed;
    assign bank_strobe = dpd_term_wr || dpd_lut_wr;
    assign bank_accept = bank_write && !wr_error;

    always_ff @(posedge clk) begin
        if (!rst_n) bank_owed <= 1'b0;
        else bank_owed <= bank_accept && !bank_strobe;
    end

    always_ff @(posedge clk) begin
        pending_q <= commit_pending;
    end

    // A commit stops pending at the end of its switch clock. Writes in that
    // clock are refused and writes in the next one accepted.
    a_pending_refuses :
    assert property (@(posedge clk) disable iff (!rst_n)
        (commit_write || shadow_write) && commit_pending |-> wr_error)
    else $error("hld_path_regs_chk: commit or shadow write accepted while a commit is pending");

    a_switch_then_accepts :
    assert property (@(posedge clk) disable iff (!rst_n)
        (commit_write || shadow_write) && pending_q && !commit_pending |-> !wr_error)
    else $error("hld_path_regs_chk: commit or shadow write refused in the clock after the switch");

    c_write_after_switch :
    cover property (@(posedge clk) disable iff (!rst_n)
        (commit_write || shadow_write) && pending_q && !commit_pending);

    c_commit_in_path_reset :
    cover property (@(posedge clk) disable iff (!rst_n) commit_write && path_reset && !wr_error);

    // Writes are judged by the owner after the mode step of their clock
    a_swap_req_new_mode :
    assert property (@(posedge clk) disable iff (!rst_n) swap_write && engine_owns_next |-> wr_error)
    else $error("hld_path_regs_chk: SWAP_REQ accepted for an engine-owned path");

    a_bank_write_new_mode :
    assert property (@(posedge clk) disable iff (!rst_n) bank_write && engine_owns_next |-> wr_error)
    else $error("hld_path_regs_chk: inactive bank write accepted for an engine-owned path");

    a_leave_adapt_accepts :
    assert property (@(posedge clk) disable iff (!rst_n)
        (swap_write || bank_write) && engine_owns && !engine_owns_next && !dpd_write_blocked &&
        !swap_busy |-> !wr_error)
    else $error("hld_path_regs_chk: write refused in the clock the path leaves ADAPT");

    // A request that a capture holds is not armed, so a second one merges
    a_held_swap_accepts :
    assert property (@(posedge clk) disable iff (!rst_n)
        swap_write && swap_hold && !swap_armed && !engine_owns_next |-> !wr_error)
    else $error("hld_path_regs_chk: SWAP_REQ refused while the capture holds the path and no swap is armed");

    // An accepted bank write reaches the port in its clock or the next, and
    // only while software holds the bank select.
    a_bank_write_owner :
    assert property (@(posedge clk) disable iff (!rst_n) bank_strobe |-> !engine_owns)
    else $error("hld_path_regs_chk: software bank write while the engine holds the bank");

    a_bank_write_delivered :
    assert property (@(posedge clk) disable iff (!rst_n) bank_owed |-> bank_strobe)
    else $error("hld_path_regs_chk: accepted bank write never reached the bank port");

    c_reset_swap_armed :
    cover property (@(posedge clk) disable iff (!rst_n) reset_write && swap_armed);

    c_reset_in_drain :
    cover property (@(posedge clk) disable iff (!rst_n) reset_write && drain);

    c_reset_commit_pending :
    cover property (@(posedge clk) disable iff (!rst_n) reset_write && commit_pending);

    c_underflow_at_clear :
    cover property (@(posedge clk) disable iff (!rst_n) underflow_clear && ev_underflow);

    c_bank_write_refused_armed :
    cover property (@(posedge clk) disable iff (!rst_n) bank_write && wr_error && swap_armed);

    c_bank_write_refused_drain :
    cover property (@(posedge clk) disable iff (!rst_n) bank_write && wr_error && drain);

endmodule

/* verilator lint_on DECLFILENAME */

// ----------------------------------------------------------------------------
// Binds
// ----------------------------------------------------------------------------
bind hld_regfile hld_regs_chk u_hld_regs_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .wr_en         (wr_en),
    .rd_start      (rd_start),
    .path_reset    (path_reset),
    .engine_reset  (engine_reset),
    .irq_clear_hit (global_wr && (wr_addr[7:2] == WORD_IRQ_STATUS) &&
                    ((wr_data[NUM_IRQ_BITS-1:0] & irq_events) != '0)),
    .ev_clip1      (ev_clip1),
    .ev_clip2      (ev_clip2)
);

bind hld_path_regs hld_path_regs_chk u_hld_path_regs_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .reset_write      (wr_accept && (wr_kind == KIND_PATH_CTRL) && wr_data[0]),
    .path_reset       (path_ctrl_reset_reg),
    .underflow_clear  (wr_accept && (wr_kind == KIND_COUNT) && (wr_count_sel == 3'd0)),
    .bank_write       (wr_en && ((wr_kind == KIND_TERM_CFG) || (wr_kind == KIND_LUT))),
    .wr_error         (wr_error),
    .ev_underflow     (ev_underflow),
    .swap_armed       (swap_armed),
    .dpd_write_blocked(dpd_write_blocked),
    .commit_pending   (commit_pending),
    .commit_write     (wr_en && (wr_kind == KIND_COMMIT) && wr_data[0]),
    .shadow_write     (wr_en && (wr_kind >= KIND_THRESH1) && (wr_kind <= KIND_CAR_PROTO) &&
                       (wr_kind != KIND_COMMIT)),
    .swap_write       (wr_en && (wr_kind == KIND_SWAP_REQ) && wr_data[0]),
    .swap_busy        (swap_busy),
    .swap_hold        (swap_hold),
    .engine_owns      (engine_owns),
    .engine_owns_next (engine_owns_next),
    .dpd_term_wr      (dpd_term_wr),
    .dpd_lut_wr       (dpd_lut_wr)
);
