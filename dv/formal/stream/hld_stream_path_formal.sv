// ============================================================================
// hld_stream_path_formal.sv : formal wrapper of the path port slices
// ============================================================================

`include "hld_defs.vh"

module hld_stream_path_formal (
    input logic clk,
    input logic rst_n,
    input logic path_reset,

    input logic                 s_axis_tx_tvalid,
    input logic [`HLD_IQ_W-1:0] s_axis_tx_tdata,
    input logic                 m_axis_dac_tready,

    // configuration, free
    input logic [                            `HLD_CFR_THRESH_W-1:0] cfr_thresh1,
    input logic [                            `HLD_CFR_THRESH_W-1:0] cfr_thresh2,
    input logic [                            `HLD_NUM_CARRIERS-1:0] car_enable,
    input logic [            `HLD_NUM_CARRIERS*`HLD_CAR_FREQ_W-1:0] car_freq,
    input logic [          `HLD_NUM_CARRIERS*`HLD_CAR_WEIGHT_W-1:0] car_weight,
    input logic [`HLD_NUM_CARRIERS*`HLD_PROTO_LEN*`HLD_PROTO_W-1:0] car_proto,
    input logic                                                     cfr_commit,
    input logic                                                     swap_req,
    input logic [                              `HLD_BOUNDARY_W-1:0] boundary_period,
    input logic [                              `HLD_BOUNDARY_W-1:0] boundary_offset,
    input logic                                                     boundary_restart
);

    localparam IQ_W = `HLD_IQ_W;
    localparam BEAT_W = `HLD_BEAT_W;

    logic              s_axis_tx_tready;
    logic              m_axis_dac_tvalid;
    logic [BEAT_W-1:0] m_axis_dac_tdata;
    logic              adv;
    logic              ev_underflow;

    hld_tx_path dut (
        .clk              (clk),
        .rst_n            (rst_n),
        .path_reset       (path_reset),
        .s_axis_tx_tvalid (s_axis_tx_tvalid),
        .s_axis_tx_tready (s_axis_tx_tready),
        .s_axis_tx_tdata  (s_axis_tx_tdata),
        .m_axis_dac_tvalid(m_axis_dac_tvalid),
        .m_axis_dac_tready(m_axis_dac_tready),
        .m_axis_dac_tdata (m_axis_dac_tdata),
        .cfr_thresh1      (cfr_thresh1),
        .cfr_thresh2      (cfr_thresh2),
        .car_enable       (car_enable),
        .car_freq         (car_freq),
        .car_weight       (car_weight),
        .car_proto        (car_proto),
        .cfr_commit       (cfr_commit),
        .swap_req         (swap_req),
        .boundary_period  (boundary_period),
        .boundary_offset  (boundary_offset),
        .boundary_restart (boundary_restart),
        .dpd_term_wr      (1'b0),
        .dpd_term_sel     ('0),
        .dpd_term_wdata   ('0),
        .dpd_term_rdata   (),
        .dpd_lut_wr       (1'b0),
        .dpd_lut_term     ('0),
        .dpd_lut_idx      ('0),
        .dpd_lut_wdata    ('0),
        .commit_pending   (),
        .cfr_bank         (),
        .cfr_active       (),
        .dpd_bank         (),
        .dpd_valid        (),
        .swap_armed       (),
        .dpd_write_blocked(),
        .sample_index     (),
        .swap_index       (),
        .switch_index     (),
        .ev_underflow     (ev_underflow),
        .ev_pulse1        (),
        .ev_clip1         (),
        .ev_pulse2        (),
        .ev_clip2         (),
        .ev_swap_done     (),
        .ev_cfr_switch    (),
        .tap_adv          (adv),
        .tap_real         (),
        .tap_data         (),
        .tap_index        ()
    );

    // ------------------------------------------------------------------------
    // Reset state
    // ------------------------------------------------------------------------
    logic started = 1'b0;
    logic rst_seen;
    logic rst_seen_last;
    logic path_reset_last;
    logic quiet;

    always @(posedge clk) begin
        started         <= 1'b1;
        rst_seen        <= !rst_n;
        rst_seen_last   <= rst_seen;
        path_reset_last <= path_reset;
    end

    // Neither reset was sampled at the last edge and none is asserted now
    assign quiet = started && !rst_seen && !path_reset;

    // ------------------------------------------------------------------------
    // Reference queues
    // ------------------------------------------------------------------------
    logic [       2:0] in_write;
    logic [       2:0] in_read;
    logic [       2:0] in_count;
    logic [  IQ_W-1:0] in_queue       [4];
    logic              in_push;
    logic              take_real;
    logic [  IQ_W-1:0] take_data;
    logic              take_seen;
    logic              take_real_seen;
    logic [  IQ_W-1:0] take_data_seen;

    logic [       2:0] out_write;
    logic [       2:0] out_read;
    logic [       2:0] out_count;
    logic [BEAT_W-1:0] out_queue      [4];
    logic              out_push;
    logic              out_pop;

    assign in_push   = s_axis_tx_tvalid && s_axis_tx_tready;
    assign in_count  = in_write - in_read;
    assign take_real = in_count != 3'd0;
    assign take_data = take_real ? in_queue[in_read[1:0]] : '0;

    assign out_push  = adv && dut.u_control.out_reg_real;
    assign out_pop   = m_axis_dac_tvalid && m_axis_dac_tready;
    assign out_count = out_write - out_read;

    always @(posedge clk) begin
        if (!rst_n || path_reset) begin
            in_write  <= 3'd0;
            in_read   <= 3'd0;
            out_write <= 3'd0;
            out_read  <= 3'd0;
        end else begin
            if (in_push) begin
                in_queue[in_write[1:0]] <= s_axis_tx_tdata;
                in_write                <= in_write + 3'd1;
            end
            if (adv && take_real) begin
                in_read <= in_read + 3'd1;
            end
            if (out_push) begin
                out_queue[out_write[1:0]] <= dut.out_reg_data;
                out_write                 <= out_write + 3'd1;
            end
            if (out_pop) begin
                out_read <= out_read + 3'd1;
            end
        end
    end

    always @(posedge clk) begin
        take_seen      <= rst_n && adv;
        take_real_seen <= take_real;
        take_data_seen <= take_data;
    end

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    always @* begin
        if (!started) assume (!rst_n);
    end

    always @(posedge clk) begin
        // no transfer in either reset
        if (started && rst_seen) begin
            assert (!s_axis_tx_tready);
            assert (!m_axis_dac_tvalid);
            assert (!adv);
        end
        if (started && path_reset) begin
            assert (!s_axis_tx_tready);
            assert (!m_axis_dac_tvalid);
            assert (!adv);
        end

        // ports ready in the first clock after a reset
        if (started && rst_seen_last && !rst_seen && !path_reset) assert (s_axis_tx_tready);
        if (started && !rst_seen && path_reset_last && !path_reset) assert (s_axis_tx_tready);

        // flow control
        if (quiet) begin
            assert (in_count <= 3'd2);
            assert (out_count <= 3'd2);
            assert ({1'b0, dut.u_in_slice.count_reg} == in_count);
            assert ({1'b0, dut.u_out_slice.count_reg} == out_count);
            assert (s_axis_tx_tready == (in_count < 3'd2));
            assert (adv == (out_count < 3'd2));
            assert (ev_underflow == (adv && !take_real));
            assert (m_axis_dac_tvalid == (out_count != 3'd0));
            if (m_axis_dac_tvalid) assert (m_axis_dac_tdata == out_queue[out_read[1:0]]);

            // slice entries, to keep the induction short
            if (in_count != 3'd0) assert (dut.u_in_slice.head_reg == in_queue[in_read[1:0]]);
            if (in_count == 3'd2) assert (dut.u_in_slice.tail_reg == in_queue[in_read[1:0]+2'd1]);
            if (out_count == 3'd2) begin
                assert (dut.u_out_slice.tail_reg == out_queue[out_read[1:0]+2'd1]);
            end
        end

        // the taken sample is the oldest entry, or empty and zero
        if (started && rst_n && !path_reset && take_seen) begin
            assert (dut.in_reg_real == take_real_seen);
            assert (dut.in_reg_data == take_data_seen);
        end
    end

    // ------------------------------------------------------------------------
    // Reachability
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (quiet) begin
            cover (in_count == 3'd2 && adv);
            cover (out_count == 3'd1 && out_pop && out_push);
            cover (adv && !take_real);
            cover (out_count == 3'd2 && !adv);
        end
        if (started && rst_seen_last && !rst_seen) cover (in_push);
        if (started && path_reset_last && !path_reset && !rst_seen) cover (in_push);
    end

endmodule
