// ============================================================================
// hld_dpd_chk.sv : predistortion actuator bank and swap checker
// ============================================================================

`include "hld_defs.vh"

module hld_dpd_chk #(
    parameter ENABLE_STAGES = 9
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic adv,

    input logic                       swap_req,
    input logic [`HLD_BOUNDARY_W-1:0] boundary_period,
    input logic [`HLD_BOUNDARY_W-1:0] boundary_offset,
    input logic                       boundary_restart,

    input logic [`HLD_INDEX_W-1:0] in_index,
    input logic [`HLD_INDEX_W-1:0] swap_index,

    input logic                   out_real,
    input logic [`HLD_BEAT_W-1:0] out_data,
    input logic                   bank,
    input logic                   bank_valid,
    input logic                   swap_armed,
    input logic                   write_blocked,
    input logic                   ev_swap_done,

    // internal
    input logic                   term_write,
    input logic                   lut_write,
    input logic                   write_bank,
    input logic                   entry_bank,
    input logic [ENABLE_STAGES:1] beat_real,
    input logic [ENABLE_STAGES:1] beat_bank
);

    localparam BOUND_W = `HLD_BOUNDARY_W;
    localparam SINCE_W = 5;
    localparam [SINCE_W-1:0] DRAIN = `HLD_DPD_DRAIN;

    // ------------------------------------------------------------------------
    // Shadow of the boundary rule and the swap
    // ------------------------------------------------------------------------
    logic               step;
    logic [BOUND_W-1:0] period_last;
    logic               shadow_boundary;
    logic               shadow_swap;

    logic [BOUND_W-1:0] count_reg;
    logic               armed_reg;
    logic [SINCE_W-1:0] since_reg;
    logic               swap_reg;
    logic               bank_reg;
    logic               valid_reg;
    logic               started_reg;

    assign step            = adv & ~clear;
    assign period_last     = (boundary_period == '0) ? '0 : boundary_period - 1'b1;
    assign shadow_boundary = (count_reg == boundary_offset);
    assign shadow_swap     = step & armed_reg & shadow_boundary;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            count_reg   <= '0;
            armed_reg   <= 1'b0;
            since_reg   <= DRAIN;
            swap_reg    <= 1'b0;
            bank_reg    <= 1'b0;
            valid_reg   <= 1'b0;
            started_reg <= 1'b0;
        end else begin
            if (clear || boundary_restart) begin
                count_reg <= '0;
            end else if (step) begin
                count_reg <= (count_reg == period_last) ? '0 : count_reg + 1'b1;
            end

            if (armed_reg) begin
                armed_reg <= ~shadow_swap;
            end else begin
                armed_reg <= swap_req;
            end

            if (clear) begin
                since_reg <= DRAIN;
            end else if (shadow_swap) begin
                since_reg <= '0;
            end else if (step && since_reg != DRAIN) begin
                since_reg <= since_reg + 1'b1;
            end

            swap_reg    <= shadow_swap;
            bank_reg    <= bank;
            valid_reg   <= bank_valid;
            started_reg <= 1'b1;
        end
    end

    // ------------------------------------------------------------------------
    // Writes never reach a bank in use
    // ------------------------------------------------------------------------
    logic [ENABLE_STAGES:1] stage_hit;

    assign stage_hit = beat_real & ~(beat_bank ^{ENABLE_STAGES{write_bank}});

    write_not_selected :
    assert property (@(posedge clk) disable iff (!rst_n)
        (term_write || lut_write) |-> (write_bank != bank))
    else $error("hld_dpd_chk: write reaches the selected bank");

    write_not_entering :
    assert property (@(posedge clk) disable iff (!rst_n)
        (term_write || lut_write) |-> !(step && entry_bank == write_bank))
    else $error("hld_dpd_chk: write reaches the bank of the entering beat");

    write_not_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
        (term_write || lut_write) |-> (stage_hit == '0))
    else $error("hld_dpd_chk: write reaches the bank of a beat in flight");

    blocked_write_dropped :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_blocked |-> !(term_write || lut_write))
    else $error("hld_dpd_chk: blocked write was accepted");

    // ------------------------------------------------------------------------
    // Swap rule
    // ------------------------------------------------------------------------
    swap_only_on_armed_boundary :
    assert property (@(posedge clk) disable iff (!rst_n)
        (started_reg && bank != bank_reg) |-> swap_reg)
    else $error("hld_dpd_chk: bank changed outside an armed boundary beat");

    swap_taken_on_armed_boundary :
    assert property (@(posedge clk) disable iff (!rst_n)
        swap_reg |-> (bank != bank_reg) && bank_valid)
    else $error("hld_dpd_chk: armed boundary beat did not swap");

    armed_matches_rule :
    assert property (@(posedge clk) disable iff (!rst_n) swap_armed == armed_reg)
    else $error("hld_dpd_chk: armed flag differs from the swap rule");

    swap_done_once :
    assert property (@(posedge clk) disable iff (!rst_n) ev_swap_done == swap_reg)
    else $error("hld_dpd_chk: swap done event differs from the swap");

    swap_inside_period :
    assert property (@(posedge clk) disable iff (!rst_n)
        shadow_swap |-> boundary_offset < ((boundary_period == '0) ? 1 : boundary_period))
    else $error("hld_dpd_chk: swap on an offset not below the period");

    swap_index_of_beat :
    assert property (@(posedge clk) disable iff (!rst_n) shadow_swap |=> swap_index == $past(
        in_index
    ))
    else $error("hld_dpd_chk: swap index is not the index of the swap beat");

    request_not_armed :
    assert property (@(posedge clk) disable iff (!rst_n) swap_req |-> !swap_armed)
    else $error("hld_dpd_chk: swap request while armed");

    // ------------------------------------------------------------------------
    // Valid flag and drain
    // ------------------------------------------------------------------------
    valid_never_falls :
    assert property (@(posedge clk) disable iff (!rst_n) (started_reg && valid_reg) |-> bank_valid)
    else $error("hld_dpd_chk: valid flag of the selected bank fell");

    blocked_covers_drain :
    assert property (@(posedge clk) disable iff (!rst_n)
        (armed_reg || since_reg != DRAIN) |-> write_blocked)
    else $error("hld_dpd_chk: write not blocked while armed or draining");

    blocked_only_in_drain :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_blocked |-> (armed_reg || since_reg != DRAIN))
    else $error("hld_dpd_chk: write blocked outside the drain");

    // ------------------------------------------------------------------------
    // Output
    // ------------------------------------------------------------------------
    empty_beat_zero :
    assert property (@(posedge clk) disable iff (!rst_n) !out_real |-> (out_data == '0))
    else $error("hld_dpd_chk: empty beat with nonzero data");

    c_swap_req_at_boundary :
    cover property (@(posedge clk) disable iff (!rst_n) swap_req && step && shadow_boundary);

    // ------------------------------------------------------------------------
    // Path reset
    // ------------------------------------------------------------------------
    logic armed_in_reset_reg;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            armed_in_reset_reg <= 1'b0;
        end else if (clear && (armed_reg || swap_req)) begin
            armed_in_reset_reg <= 1'b1;
        end else if (shadow_swap) begin
            armed_in_reset_reg <= 1'b0;
        end
    end

    reset_keeps_swap :
    assert property (@(posedge clk) disable iff (!rst_n) clear && swap_armed |=> swap_armed)
    else $error("hld_dpd_chk: path reset dropped an armed swap");

    c_write_in_reset :
    cover property (@(posedge clk) disable iff (!rst_n) clear && (term_write || lut_write));

    c_swap_req_in_reset :
    cover property (@(posedge clk) disable iff (!rst_n) clear && swap_req);

    c_swap_after_reset :
    cover property (@(posedge clk) disable iff (!rst_n) shadow_swap && armed_in_reset_reg);

endmodule

bind hld_dpd_actuator hld_dpd_chk u_hld_dpd_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .clear           (clear),
    .adv             (adv),
    .swap_req        (swap_req),
    .boundary_period (boundary_period),
    .boundary_offset (boundary_offset),
    .boundary_restart(boundary_restart),
    .in_index        (in_index),
    .swap_index      (swap_index),
    .out_real        (out_real),
    .out_data        (out_data),
    .bank            (bank),
    .bank_valid      (bank_valid),
    .swap_armed      (swap_armed),
    .write_blocked   (write_blocked),
    .ev_swap_done    (ev_swap_done),
    .term_write      (term_write),
    .lut_write       (lut_write),
    .write_bank      (write_bank),
    .entry_bank      (entry_bank),
    .beat_real       (beat_real_reg[9:1]),
    .beat_bank       (beat_bank_reg)
);
