// ============================================================================
// hld_cfr_gen.v : crest reduction pulse generator
// ============================================================================

`include "hld_defs.vh"

module hld_cfr_gen (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire adv,

    // allocation
    input wire                       start,
    input wire                       start_bank,
    input wire [2*`HLD_EXCESS_W-1:0] excess,

    // pulse banks
    input wire [`HLD_PULSE_BANK_W-1:0] pulse_bank0,
    input wire [`HLD_PULSE_BANK_W-1:0] pulse_bank1,

    // state
    output wire busy,
    output wire active,
    output wire bank,

    // registered products of excess and tap
    output wire [`HLD_EXCESS_W+`HLD_PULSE_COEF_W-1:0] prod_ii,
    output wire [`HLD_EXCESS_W+`HLD_PULSE_COEF_W-1:0] prod_qq,
    output wire [`HLD_EXCESS_W+`HLD_PULSE_COEF_W-1:0] prod_iq,
    output wire [`HLD_EXCESS_W+`HLD_PULSE_COEF_W-1:0] prod_qi
);

    // ------------------------------------------------------------------------
    // Widths
    // ------------------------------------------------------------------------

    localparam LEN = `HLD_PULSE_LEN;
    localparam ENTRY_W = `HLD_PULSE_ENTRY_W;
    localparam COEF_W = `HLD_PULSE_COEF_W;
    localparam EXCESS_W = `HLD_EXCESS_W;
    localparam PROD_W = EXCESS_W + COEF_W;

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------

    reg        [       LEN-1:0] tap_reg;
    reg        [       LEN-1:0] tap_next;
    reg                         bank_reg;
    reg                         bank_next;
    reg                         load_reg;
    reg        [2*EXCESS_W-1:0] excess_reg;
    reg        [2*EXCESS_W-1:0] excess_next;
    reg        [   ENTRY_W-1:0] entry_reg;
    reg        [   ENTRY_W-1:0] entry_next;
    reg signed [    PROD_W-1:0] prod_ii_reg;
    reg signed [    PROD_W-1:0] prod_qq_reg;
    reg signed [    PROD_W-1:0] prod_iq_reg;
    reg signed [    PROD_W-1:0] prod_qi_reg;

    // ------------------------------------------------------------------------
    // Tap pointer and latched pulse
    // ------------------------------------------------------------------------

    // The excess is latched one advance after start. A generator restarted on
    // its last tap then still multiplies that tap by the old excess.

    always @* begin
        tap_next    = start ? {{(LEN - 1) {1'b0}}, 1'b1} : {tap_reg[LEN-2:0], 1'b0};
        bank_next   = start ? start_bank : bank_reg;
        excess_next = load_reg ? excess : excess_reg;
    end

    // ------------------------------------------------------------------------
    // Table read
    // ------------------------------------------------------------------------

    wire    [LEN-1:0] select0 = tap_reg & {LEN{~bank_reg}};
    wire    [LEN-1:0] select1 = tap_reg & {LEN{bank_reg}};

    integer           k;
    always @* begin
        entry_next = {ENTRY_W{1'b0}};
        for (k = 0; k < LEN; k = k + 1) begin
            entry_next = entry_next
                | ({ENTRY_W{select0[k]}} & pulse_bank0[k*ENTRY_W+:ENTRY_W])
                | ({ENTRY_W{select1[k]}} & pulse_bank1[k*ENTRY_W+:ENTRY_W]);
        end
    end

    // ------------------------------------------------------------------------
    // Products
    // ------------------------------------------------------------------------

    wire signed [EXCESS_W-1:0] excess_i = excess_reg[EXCESS_W-1:0];
    wire signed [EXCESS_W-1:0] excess_q = excess_reg[2*EXCESS_W-1:EXCESS_W];
    wire signed [  COEF_W-1:0] coef_i = entry_reg[COEF_W-1:0];
    wire signed [  COEF_W-1:0] coef_q = entry_reg[2*COEF_W-1:COEF_W];

    // ------------------------------------------------------------------------
    // State update
    // ------------------------------------------------------------------------

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            tap_reg     <= {LEN{1'b0}};
            bank_reg    <= 1'b0;
            load_reg    <= 1'b0;
            excess_reg  <= {(2 * EXCESS_W) {1'b0}};
            entry_reg   <= {ENTRY_W{1'b0}};
            prod_ii_reg <= {PROD_W{1'b0}};
            prod_qq_reg <= {PROD_W{1'b0}};
            prod_iq_reg <= {PROD_W{1'b0}};
            prod_qi_reg <= {PROD_W{1'b0}};
        end else if (adv) begin
            tap_reg     <= tap_next;
            bank_reg    <= bank_next;
            load_reg    <= start;
            excess_reg  <= excess_next;
            entry_reg   <= entry_next;
            prod_ii_reg <= excess_i * coef_i;
            prod_qq_reg <= excess_q * coef_q;
            prod_iq_reg <= excess_i * coef_q;
            prod_qi_reg <= excess_q * coef_i;
        end
    end

    // A pulse that reads its last tap now can be replaced in this advance
    assign busy    = |tap_reg[LEN-2:0];
    assign active  = |tap_reg;
    assign bank    = bank_reg;
    assign prod_ii = prod_ii_reg;
    assign prod_qq = prod_qq_reg;
    assign prod_iq = prod_iq_reg;
    assign prod_qi = prod_qi_reg;

endmodule
