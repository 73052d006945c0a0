// ============================================================================
// hld_axil_chk.sv : AXI4-Lite slave protocol and latency checker
// ============================================================================

`include "hld_defs.vh"

module hld_axil_chk (
    input logic clk,
    input logic rst_n,

    input logic [15:0] s_axil_awaddr,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [15:0] s_axil_araddr,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic        irq,

    input logic [`HLD_NUM_PATHS-1:0] dpd_term_wr,
    input logic [`HLD_NUM_PATHS-1:0] dpd_lut_wr,
    input logic [`HLD_NUM_PATHS-1:0] dpd_write_blocked
);

    // ------------------------------------------------------------------------
    // Outstanding transfers
    // ------------------------------------------------------------------------
    logic aw_handshake;
    logic w_handshake;
    logic b_handshake;
    logic ar_handshake;
    logic r_handshake;
    logic aw_held;
    logic w_held;
    logic ar_held;
    logic pair_done;
    logic run;

    // Reads of the engine windows may take up to 64 clocks
    localparam int WAIT_W = 7;
    localparam logic [WAIT_W-1:0] WAIT_LIMIT = 7'd64;

    logic              ar_window;
    logic              read_window;
    logic [WAIT_W-1:0] read_wait;

    // The ports leave reset one clock after rst_n is sampled high
    always_ff @(posedge clk) run <= rst_n;

    assign aw_handshake = s_axil_awvalid && s_axil_awready;
    assign w_handshake  = s_axil_wvalid && s_axil_wready;
    assign b_handshake  = s_axil_bvalid && s_axil_bready;
    assign ar_handshake = s_axil_arvalid && s_axil_arready;
    assign r_handshake  = s_axil_rvalid && s_axil_rready;

    // Engine windows at 0x0400 to 0x07FF and from 0x8000
    assign ar_window    = (s_axil_araddr[15:10] == 6'b000001) || s_axil_araddr[15];

    // The second of the address and data handshakes
    assign pair_done    = (aw_handshake && (w_held || w_handshake)) || (w_handshake && aw_held);

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            aw_held <= 1'b0;
            w_held  <= 1'b0;
            ar_held <= 1'b0;
        end else begin
            if (aw_handshake) aw_held <= 1'b1;
            if (w_handshake) w_held <= 1'b1;
            if (b_handshake) begin
                aw_held <= 1'b0;
                w_held  <= 1'b0;
            end
            if (ar_handshake) ar_held <= 1'b1;
            if (r_handshake) ar_held <= 1'b0;
        end
    end

    // Clocks since the AR handshake, held once rvalid rises
    always_ff @(posedge clk) begin
        if (!rst_n) begin
            read_window <= 1'b0;
            read_wait   <= '0;
        end else if (ar_handshake) begin
            read_window <= ar_window;
            read_wait   <= 7'd1;
        end else if (ar_held && !s_axil_rvalid && (read_wait < WAIT_LIMIT)) begin
            read_wait <= read_wait + 7'd1;
        end
    end

    // One response per request, counted modulo 4
    logic [1:0] write_requests;
    logic [1:0] write_responses;
    logic [1:0] read_requests;
    logic [1:0] read_responses;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            write_requests  <= '0;
            write_responses <= '0;
            read_requests   <= '0;
            read_responses  <= '0;
        end else begin
            if (pair_done) write_requests <= write_requests + 2'd1;
            if (b_handshake) write_responses <= write_responses + 2'd1;
            if (ar_handshake) read_requests <= read_requests + 2'd1;
            if (r_handshake) read_responses <= read_responses + 2'd1;
        end
    end

    a_write_response_count :
    assert property (@(posedge clk) disable iff (!rst_n || !run)
        (write_requests - write_responses) == (aw_held && w_held ? 2'd1 : 2'd0));

    a_read_response_count :
    assert property (@(posedge clk) disable iff (!rst_n || !run)
        (read_requests - read_responses) == (ar_held ? 2'd1 : 2'd0));

    // ------------------------------------------------------------------------
    // Reset
    // ------------------------------------------------------------------------
    a_reset_quiet :
    assert property (@(posedge clk) !rst_n |=>
        !s_axil_awready && !s_axil_wready && !s_axil_arready &&
        !s_axil_bvalid && !s_axil_rvalid && !irq);

    a_reset_exit_ready :
    assert property (@(posedge clk) $rose(
        rst_n
    ) |=> s_axil_awready && s_axil_wready && s_axil_arready);

    // ------------------------------------------------------------------------
    // Handshake rules
    // ------------------------------------------------------------------------
    a_aw_hold :
    assert property (@(posedge clk) disable iff (!rst_n || !run)
        s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
        s_axil_awaddr
    ));

    a_w_hold :
    assert property (@(posedge clk) disable iff (!rst_n || !run)
        s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
        s_axil_wdata
    ));

    a_ar_hold :
    assert property (@(posedge clk) disable iff (!rst_n || !run)
        s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
        s_axil_araddr
    ));

    a_b_hold :
    assert property (@(posedge clk) disable iff (!rst_n || !run)
        s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
        s_axil_bresp
    ));

    a_r_hold :
    assert property (@(posedge clk) disable iff (!rst_n || !run)
        s_axil_rvalid && !s_axil_rready |=>
        s_axil_rvalid && $stable(
        s_axil_rdata
    ) && $stable(
        s_axil_rresp
    ));

    a_b_after_aw_w :
    assert property (@(posedge clk) disable iff (!rst_n || !run) s_axil_bvalid |-> aw_held && w_held);

    a_r_after_ar :
    assert property (@(posedge clk) disable iff (!rst_n || !run) s_axil_rvalid |-> ar_held);

    a_resp_code :
    assert property (@(posedge clk) disable iff (!rst_n || !run)
        (s_axil_bvalid |-> (s_axil_bresp == 2'b00 || s_axil_bresp == 2'b10)) and
        (s_axil_rvalid |-> (s_axil_rresp == 2'b00 || s_axil_rresp == 2'b10)));

    // One outstanding transfer per channel, ready exactly while none is held
    a_awready_idle :
    assert property (@(posedge clk) disable iff (!rst_n || !run) s_axil_awready == !aw_held);

    a_wready_idle :
    assert property (@(posedge clk) disable iff (!rst_n || !run) s_axil_wready == !w_held);

    a_arready_idle :
    assert property (@(posedge clk) disable iff (!rst_n || !run) s_axil_arready == !ar_held);

    // ------------------------------------------------------------------------
    // Latencies
    // ------------------------------------------------------------------------
    a_write_latency :
    assert property (@(posedge clk) disable iff (!rst_n || !run)
        pair_done |=> !s_axil_bvalid ##1 s_axil_bvalid);

    a_read_latency :
    assert property (@(posedge clk) disable iff (!rst_n || !run)
        ar_handshake && !ar_window |=> !s_axil_rvalid ##1 s_axil_rvalid);

    a_window_read_early :
    assert property (@(posedge clk) disable iff (!rst_n || !run)
        ar_handshake && ar_window |=> !s_axil_rvalid);

    a_window_read_late :
    assert property (@(posedge clk) disable iff (!rst_n || !run)
        ar_held && read_window && !s_axil_rvalid |-> read_wait < WAIT_LIMIT);

    // ------------------------------------------------------------------------
    // Actuator writes
    // ------------------------------------------------------------------------

    // The actuator drops a write while it is blocked. Such a write must be
    // refused here and never forwarded.
    a_no_blocked_dpd_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        ((dpd_term_wr | dpd_lut_wr) & dpd_write_blocked) == '0);

endmodule

bind hld_regfile hld_axil_chk u_hld_axil_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axil_awaddr    (s_axil_awaddr),
    .s_axil_awvalid   (s_axil_awvalid),
    .s_axil_awready   (s_axil_awready),
    .s_axil_wdata     (s_axil_wdata),
    .s_axil_wvalid    (s_axil_wvalid),
    .s_axil_wready    (s_axil_wready),
    .s_axil_bresp     (s_axil_bresp),
    .s_axil_bvalid    (s_axil_bvalid),
    .s_axil_bready    (s_axil_bready),
    .s_axil_araddr    (s_axil_araddr),
    .s_axil_arvalid   (s_axil_arvalid),
    .s_axil_arready   (s_axil_arready),
    .s_axil_rdata     (s_axil_rdata),
    .s_axil_rresp     (s_axil_rresp),
    .s_axil_rvalid    (s_axil_rvalid),
    .s_axil_rready    (s_axil_rready),
    .irq              (irq),
    .dpd_term_wr      (dpd_term_wr),
    .dpd_lut_wr       (dpd_lut_wr),
    .dpd_write_blocked(dpd_write_blocked)
);
