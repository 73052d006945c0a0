// ============================================================================
// hld_dpd_formal.sv : formal wrapper of the predistortion bank swap
// ============================================================================

`include "hld_defs.vh"

module hld_dpd_formal (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic adv,

    input logic                    in_real,
    input logic [`HLD_INDEX_W-1:0] in_index,

    // register writes, the boundary settings change in the clock after
    input logic                       swap_req,
    input logic                       write_period,
    input logic                       write_offset,
    input logic [`HLD_BOUNDARY_W-1:0] write_value,

    input logic                       term_wr,
    input logic [`HLD_DPD_TERM_W-1:0] term_sel,
    input logic                       lut_wr,
    input logic [`HLD_DPD_TERM_W-1:0] lut_term,
    input logic [`HLD_LUT_ADDR_W-1:0] lut_idx
);

    localparam BOUND_W = `HLD_BOUNDARY_W;
    localparam INDEX_W = `HLD_INDEX_W;
    localparam NUM_TERMS = `HLD_DPD_NUM_TERMS;
    localparam DRAIN_W = 5;
    localparam [DRAIN_W-1:0] DRAIN = `HLD_DPD_DRAIN;

    // Beats read their bank up to the term enable stage
    localparam READ_STAGES = 9;

    // ------------------------------------------------------------------------
    // Boundary settings, as the path registers hold them
    // ------------------------------------------------------------------------
    logic [BOUND_W-1:0] period;
    logic [BOUND_W-1:0] offset;
    logic               restart;

    assign restart = write_period || write_offset;

    always @(posedge clk) begin
        if (!rst_n) begin
            period <= BOUND_W'(1);
            offset <= '0;
        end else begin
            if (write_period) period <= write_value;
            if (write_offset) offset <= write_value;
        end
    end

    // ------------------------------------------------------------------------
    // Actuator under proof
    // ------------------------------------------------------------------------
    logic               bank;
    logic               bank_valid;
    logic               swap_armed;
    logic               write_blocked;
    logic [INDEX_W-1:0] swap_index;
    logic               ev_swap_done;

    hld_dpd_actuator dut (
        .clk             (clk),
        .rst_n           (rst_n),
        .clear           (clear),
        .adv             (adv),
        .in_real         (in_real),
        .in_data         ('0),
        .in_index        (in_index),
        .out_real        (),
        .out_data        (),
        .swap_req        (swap_req),
        .boundary_period (period),
        .boundary_offset (offset),
        .boundary_restart(restart),
        .term_wr         (term_wr),
        .term_sel        (term_sel),
        .term_wdata      ('0),
        .term_rdata      (),
        .lut_wr          (lut_wr),
        .lut_term        (lut_term),
        .lut_idx         (lut_idx),
        .lut_wdata       ('0),
        .bank            (bank),
        .bank_valid      (bank_valid),
        .swap_armed      (swap_armed),
        .write_blocked   (write_blocked),
        .swap_index      (swap_index),
        .ev_swap_done    (ev_swap_done)
    );

    // ------------------------------------------------------------------------
    // Boundary rule and swap after the specification
    // ------------------------------------------------------------------------
    logic                 started = 1'b0;
    logic                 step;
    logic [  BOUND_W-1:0] period_used;
    logic [  BOUND_W-1:0] count;
    logic                 boundary;
    logic                 swap;
    logic                 select;
    logic [          1:0] valid;
    logic                 armed;
    logic [  DRAIN_W-1:0] drain;
    logic                 swap_last;
    logic [  DRAIN_W-1:0] drain_last;
    logic [  INDEX_W-1:0] index_at_swap;
    logic                 entry_bank;
    logic [READ_STAGES:1] flight_real;
    logic [READ_STAGES:1] flight_bank;

    assign step        = rst_n && !clear && adv;
    assign period_used = (period == '0) ? BOUND_W'(1) : period;
    assign boundary    = (offset < period_used) && (count == offset);
    assign swap        = step && armed && boundary;
    assign entry_bank  = select ^ swap;

    always @(posedge clk) begin
        started    <= 1'b1;
        swap_last  <= rst_n && swap;
        drain_last <= rst_n ? drain : '0;
        if (!rst_n) begin
            count       <= '0;
            select      <= 1'b0;
            valid       <= 2'b00;
            armed       <= 1'b0;
            drain       <= '0;
            flight_real <= '0;
            flight_bank <= '0;
        end else begin
            if (clear || restart) begin
                count <= '0;
            end else if (step) begin
                count <= (count == period_used - 1'b1) ? '0 : count + 1'b1;
            end

            if (swap) begin
                select         <= !select;
                valid[!select] <= 1'b1;
                armed          <= 1'b0;
                index_at_swap  <= in_index;
            end else if (!armed && swap_req) begin
                armed <= 1'b1;
            end

            if (clear) begin
                drain <= '0;
            end else if (swap) begin
                drain <= DRAIN;
            end else if (step && drain != '0) begin
                drain <= drain - 1'b1;
            end

            if (clear) begin
                flight_real <= '0;
            end else if (step) begin
                flight_real <= {flight_real[READ_STAGES-1:1], in_real};
                flight_bank <= {flight_bank[READ_STAGES-1:1], entry_bank};
            end
        end
    end

    // ------------------------------------------------------------------------
    // Writes that reach a bank
    // ------------------------------------------------------------------------
    logic [2*NUM_TERMS-1:0] lut_port_write;
    logic [2*NUM_TERMS-1:0] lut_port_bank;
    logic                   term_write;
    logic                   any_write;
    logic [2*NUM_TERMS-1:0] write_to_active;
    logic [2*NUM_TERMS-1:0] write_to_flight;
    logic                   term_to_active;
    logic                   term_to_flight;

    for (genvar t = 0; t < NUM_TERMS; t++) begin : g_port
        assign lut_port_write[2*t]   = dut.g_term[t].u_lut0.wr_en;
        assign lut_port_write[2*t+1] = dut.g_term[t].u_lut1.wr_en;
        assign lut_port_bank[2*t]    = dut.g_term[t].u_lut0.wr_addr[`HLD_LUT_ADDR_W];
        assign lut_port_bank[2*t+1]  = dut.g_term[t].u_lut1.wr_addr[`HLD_LUT_ADDR_W];
    end

    assign term_write = dut.term_write;
    assign any_write  = term_write || (lut_port_write != '0);

    always @* begin
        for (int p = 0; p < 2 * NUM_TERMS; p++) begin
            write_to_active[p] = lut_port_write[p] && lut_port_bank[p] == select;
            write_to_flight[p] = lut_port_write[p]
                && ((flight_real & ~(flight_bank ^ {READ_STAGES{lut_port_bank[p]}})) != '0
                || (step && in_real && entry_bank == lut_port_bank[p]));
        end
        term_to_active = term_write && dut.write_bank == select;
        term_to_flight = term_write
            && ((flight_real & ~(flight_bank ^ {READ_STAGES{dut.write_bank}})) != '0
            || (step && in_real && entry_bank == dut.write_bank));
    end

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    always @* begin
        if (!started) assume (!rst_n);
    end

    always @(posedge clk) begin
        if (started && rst_n) begin
            // no write reaches the active bank or a bank read by a beat in flight
            assert (write_to_active == '0 && !term_to_active);
            assert (write_to_flight == '0 && !term_to_flight);

            // writes are refused from arming until the drain ends, and only then
            assert (write_blocked == (armed || drain != '0));
            assert (term_write == (term_wr && !write_blocked));
            assert ((lut_port_write != '0) == (lut_wr && !write_blocked));

            // a swap takes effect only on an armed boundary beat
            assert (bank == select);
            assert (bank_valid == valid[select]);
            assert (swap_armed == armed);
            assert (dut.swap_take == swap);
            assert (ev_swap_done == swap_last);
            if (swap_last) assert (swap_index == index_at_swap);
        end

        // actuator state, to keep the induction short
        if (started && rst_n) begin
            assert (dut.boundary_count_reg == count);
            assert (count < period_used || count == '0);
            assert (dut.drain_reg == drain && drain <= DRAIN);
            assert (dut.bank_valid_reg == valid);
            assert (dut.beat_real_reg[READ_STAGES:1] == flight_real);
            assert (((dut.beat_bank_reg ^ flight_bank) & flight_real) == '0);
            if (swap_last) assert (valid[select]);

            // beats that entered since the last swap carry the selected bank
            for (int k = 1; k <= READ_STAGES; k++) begin
                if (flight_real[k] && (drain == '0 || k <= 1 + DRAIN - drain)) begin
                    assert (flight_bank[k] == select);
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Reachability
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (started && rst_n) begin
            cover (swap && period > BOUND_W'(2) && offset != '0);
            cover (swap && period == '0);
            cover (swap && clear == 1'b0 && restart);
            cover (armed && step && offset >= period_used && period_used > BOUND_W'(1));
            cover (swap_last && valid == 2'b11 && select);
            cover (any_write && flight_real != '0 && drain == '0 && !armed);
            cover (term_wr && write_blocked && drain == 5'd1);
            cover (any_write && drain_last == 5'd1);
        end
    end

endmodule
