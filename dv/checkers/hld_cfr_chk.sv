// ============================================================================
// hld_cfr_chk.sv : crest reduction stage pool and bank checker
// ============================================================================

module hld_cfr_chk #(
    parameter NUM_GEN    = 8,
    parameter LATENCY    = 45,
    parameter PEAK_DELAY = 10,
    parameter BUSY_LEN   = 48
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic               adv,
    input logic               in_real,
    input logic [       31:0] in_data,
    input logic               in_bank,
    input logic [       14:0] thresh_bank0,
    input logic [       14:0] thresh_bank1,
    input logic               null_bank0,
    input logic               null_bank1,
    input logic               peak_found,
    input logic [NUM_GEN-1:0] gen_start,
    input logic [NUM_GEN-1:0] gen_busy,
    input logic [NUM_GEN-1:0] gen_active,
    input logic [NUM_GEN-1:0] gen_bank,
    input logic               ev_pulse,
    input logic               ev_clip,
    input logic [        1:0] bank_in_use,
    input logic [  LATENCY:1] real_line,
    input logic [  LATENCY:1] tag_line,
    input logic               out_real,
    input logic [       31:0] out_data
);

    // ------------------------------------------------------------------------
    // Shadow state
    // ------------------------------------------------------------------------

    localparam COUNT_W = $clog2(BUSY_LEN);
    localparam [COUNT_W-1:0] BUSY_LOAD = BUSY_LEN - 1;

    logic [   COUNT_W-1:0] busy_count  [NUM_GEN];
    logic [   NUM_GEN-1:0] shadow_busy;
    logic [PEAK_DELAY-1:0] peak_pipe;
    logic                  peak_due;

    always_ff @(posedge clk) begin
        if (!rst_n || clear) begin
            peak_pipe <= '0;
        end else if (adv) begin
            peak_pipe <= {peak_pipe[PEAK_DELAY-2:0], peak_found};
        end
    end

    assign peak_due = peak_pipe[PEAK_DELAY-1];

    for (genvar gen = 0; gen < NUM_GEN; gen++) begin : g_shadow
        always_ff @(posedge clk) begin
            if (!rst_n || clear) begin
                busy_count[gen] <= '0;
            end else if (adv) begin
                if (gen_start[gen]) begin
                    busy_count[gen] <= BUSY_LOAD;
                end else if (busy_count[gen] != '0) begin
                    busy_count[gen] <= busy_count[gen] - 1'b1;
                end
            end
        end

        assign shadow_busy[gen] = busy_count[gen] != '0;

        // allocation
        a_start_free :
        assert property (@(posedge clk) disable iff (!rst_n) gen_start[gen] |-> !shadow_busy[gen]);
        a_busy_match :
        assert property (@(posedge clk) disable iff (!rst_n) gen_busy[gen] == shadow_busy[gen]);

        // a generator reading its table keeps the bank in use
        a_gen_bank :
        assert property (@(posedge clk) disable iff (!rst_n)
            gen_active[gen] |-> bank_in_use[gen_bank[gen]]);
    end

    // ------------------------------------------------------------------------
    // Peaks and events
    // ------------------------------------------------------------------------

    a_peak_event :
    assert property (@(posedge clk) disable iff (!rst_n)
        (adv && !clear && peak_due) |-> (ev_pulse ^ ev_clip));

    a_event_peak :
    assert property (@(posedge clk) disable iff (!rst_n)
        (ev_pulse || ev_clip) |-> (adv && !clear && peak_due));

    a_clip_full :
    assert property (@(posedge clk) disable iff (!rst_n) ev_clip |-> (&shadow_busy));

    a_clip_no_start :
    assert property (@(posedge clk) disable iff (!rst_n) ev_clip |-> (gen_start == '0));

    a_pulse_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) ev_pulse |-> $onehot(gen_start));

    a_start_event :
    assert property (@(posedge clk) disable iff (!rst_n) (gen_start != '0) |-> ev_pulse);

    a_pulse_lowest :
    assert property (@(posedge clk) disable iff (!rst_n)
        ev_pulse |-> (((gen_start - 1'b1) & ~shadow_busy) == '0));

    // ------------------------------------------------------------------------
    // Peaks after the specification
    // ------------------------------------------------------------------------

    // Peak of sample n is known when n+1 enters and due when n+15 enters
    localparam DUE_DELAY = 14;

    logic signed [         15:0] entry_i;
    logic signed [         15:0] entry_q;
    logic        [         31:0] entry_power;
    logic        [         31:0] power_line     [2];
    logic        [         29:0] entered_limit;
    logic                        entered_real;
    logic                        entered_bank;
    logic        [         14:0] entered_thresh;
    logic                        spec_peak;
    logic        [DUE_DELAY-1:0] spec_line;

    assign entry_i = in_real ? in_data[15:0] : 16'sd0;
    assign entry_q = in_real ? in_data[31:16] : 16'sd0;
    assign entry_power = 32'(entry_i * entry_i) + 32'(entry_q * entry_q);

    // The threshold is read in the advance after the sample enters
    assign entered_thresh = !entered_real ? 15'd0 : entered_bank ?
        (null_bank1 ? 15'd0 : thresh_bank1) : (null_bank0 ? 15'd0 : thresh_bank0);

    assign entered_limit = 30'(entered_thresh * entered_thresh);
    assign spec_peak = (entered_limit != '0) && (power_line[0] > {2'b00, entered_limit})
        && (power_line[0] >= power_line[1]) && (power_line[0] > entry_power);

    always_ff @(posedge clk) begin
        if (!rst_n || clear) begin
            power_line[0] <= '0;
            power_line[1] <= '0;
            entered_real  <= 1'b0;
            entered_bank  <= 1'b0;
            spec_line     <= '0;
        end else if (adv) begin
            power_line[0] <= entry_power;
            power_line[1] <= power_line[0];
            entered_real  <= in_real;
            entered_bank  <= in_bank;
            spec_line     <= {spec_line[DUE_DELAY-2:0], spec_peak};
        end
    end

    a_spec_peak :
    assert property (@(posedge clk) disable iff (!rst_n)
        (adv && !clear) |-> ((ev_pulse || ev_clip) == spec_line[DUE_DELAY-1]));

    // ------------------------------------------------------------------------
    // Banks in use
    // ------------------------------------------------------------------------

    for (genvar pos = 1; pos <= LATENCY; pos++) begin : g_line
        a_sample_bank :
        assert property (@(posedge clk) disable iff (!rst_n)
            real_line[pos] |-> bank_in_use[tag_line[pos]]);
    end

    // ------------------------------------------------------------------------
    // Output, stalls and path reset
    // ------------------------------------------------------------------------

    a_empty_zero :
    assert property (@(posedge clk) disable iff (!rst_n) !out_real |-> (out_data == '0));

    a_stall_hold :
    assert property (@(posedge clk) disable iff (!rst_n) (!adv && !clear) |=> ($stable(
        out_data
    ) && $stable(
        out_real
    ) && $stable(
        gen_active
    ) && $stable(
        real_line
    )));

    a_clear_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        clear |=> (gen_active == '0 && real_line == '0 && bank_in_use == 2'b00));

    // generators of both banks busy, so the switch fell inside a burst
    c_switch_in_burst :
    cover property (@(posedge clk) disable iff (!rst_n || clear)
        ((gen_busy & gen_bank) != '0) && ((gen_busy & ~gen_bank) != '0));

endmodule

bind hld_cfr_stage hld_cfr_chk u_hld_cfr_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .adv         (adv),
    .in_real     (in_real),
    .in_data     (in_data),
    .in_bank     (in_bank),
    .thresh_bank0(thresh_bank0),
    .thresh_bank1(thresh_bank1),
    .null_bank0  (null_bank0),
    .null_bank1  (null_bank1),
    .peak_found  (peak_reg[5]),
    .gen_start   (gen_start),
    .gen_busy    (gen_busy),
    .gen_active  (gen_active),
    .gen_bank    (gen_bank),
    .ev_pulse    (ev_pulse),
    .ev_clip     (ev_clip),
    .bank_in_use (bank_in_use),
    .real_line   (real_line),
    .tag_line    (tag_line),
    .out_real    (out_real),
    .out_data    (out_data)
);
