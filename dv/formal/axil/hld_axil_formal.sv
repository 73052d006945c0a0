// ============================================================================
// hld_axil_formal.sv : formal wrapper of the AXI4-Lite slave
// ============================================================================

`include "hld_defs.vh"

module hld_axil_formal (
    input logic clk,
    input logic rst_n,

    input logic [`HLD_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                        s_axil_awvalid,
    input logic [`HLD_AXIL_DATA_W-1:0] s_axil_wdata,
    input logic                        s_axil_wvalid,
    input logic                        s_axil_bready,
    input logic [`HLD_AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic                        s_axil_arvalid,
    input logic                        s_axil_rready,

    // register file side, free
    input logic                        wr_error,
    input logic                        rd_ready,
    input logic [`HLD_AXIL_DATA_W-1:0] rd_data,
    input logic                        rd_error
);

    localparam ADDR_W = `HLD_AXIL_ADDR_W;
    localparam DATA_W = `HLD_AXIL_DATA_W;

    logic              s_axil_awready;
    logic              s_axil_wready;
    logic [       1:0] s_axil_bresp;
    logic              s_axil_bvalid;
    logic              s_axil_arready;
    logic [DATA_W-1:0] s_axil_rdata;
    logic [       1:0] s_axil_rresp;
    logic              s_axil_rvalid;
    logic              wr_en;
    logic [ADDR_W-1:0] wr_addr;
    logic [DATA_W-1:0] wr_data;
    logic [ADDR_W-1:0] rd_addr;
    logic              rd_start;

    hld_axil_slave dut (
        .clk           (clk),
        .rst_n         (rst_n),
        .s_axil_awaddr (s_axil_awaddr),
        .s_axil_awvalid(s_axil_awvalid),
        .s_axil_awready(s_axil_awready),
        .s_axil_wdata  (s_axil_wdata),
        .s_axil_wvalid (s_axil_wvalid),
        .s_axil_wready (s_axil_wready),
        .s_axil_bresp  (s_axil_bresp),
        .s_axil_bvalid (s_axil_bvalid),
        .s_axil_bready (s_axil_bready),
        .s_axil_araddr (s_axil_araddr),
        .s_axil_arvalid(s_axil_arvalid),
        .s_axil_arready(s_axil_arready),
        .s_axil_rdata  (s_axil_rdata),
        .s_axil_rresp  (s_axil_rresp),
        .s_axil_rvalid (s_axil_rvalid),
        .s_axil_rready (s_axil_rready),
        .wr_en         (wr_en),
        .wr_addr       (wr_addr),
        .wr_data       (wr_data),
        .wr_error      (wr_error),
        .rd_addr       (rd_addr),
        .rd_start      (rd_start),
        .rd_ready      (rd_ready),
        .rd_data       (rd_data),
        .rd_error      (rd_error)
    );

    // ------------------------------------------------------------------------
    // Handshakes and reset state
    // ------------------------------------------------------------------------
    logic started = 1'b0;
    logic rst_seen;
    logic rst_seen_last;
    logic aw_handshake;
    logic w_handshake;
    logic b_handshake;
    logic ar_handshake;
    logic r_handshake;

    assign aw_handshake = s_axil_awvalid && s_axil_awready;
    assign w_handshake  = s_axil_wvalid && s_axil_wready;
    assign b_handshake  = s_axil_bvalid && s_axil_bready;
    assign ar_handshake = s_axil_arvalid && s_axil_arready;
    assign r_handshake  = s_axil_rvalid && s_axil_rready;

    always @(posedge clk) begin
        started       <= 1'b1;
        rst_seen      <= !rst_n;
        rst_seen_last <= rst_seen;
    end

    // ------------------------------------------------------------------------
    // Write reference
    // ------------------------------------------------------------------------
    logic              aw_held;
    logic              w_held;
    logic              performed;
    logic [ADDR_W-1:0] held_addr;
    logic [DATA_W-1:0] held_data;
    logic [       1:0] expect_bresp;
    logic [       2:0] write_requests;
    logic [       2:0] write_responses;
    logic              write_due;

    assign write_due = aw_held && w_held && !performed;

    always @(posedge clk) begin
        if (!rst_n) begin
            aw_held         <= 1'b0;
            w_held          <= 1'b0;
            performed       <= 1'b0;
            write_requests  <= 3'd0;
            write_responses <= 3'd0;
        end else begin
            if (aw_handshake) begin
                aw_held   <= 1'b1;
                held_addr <= s_axil_awaddr;
            end
            if (w_handshake) begin
                w_held    <= 1'b1;
                held_data <= s_axil_wdata;
            end
            if ((aw_handshake || aw_held) && (w_handshake || w_held) && !(aw_held && w_held)) begin
                write_requests <= write_requests + 3'd1;
            end
            if (write_due) begin
                performed    <= 1'b1;
                expect_bresp <= wr_error ? `HLD_RESP_SLVERR : `HLD_RESP_OKAY;
            end
            if (b_handshake) begin
                aw_held         <= 1'b0;
                w_held          <= 1'b0;
                performed       <= 1'b0;
                write_responses <= write_responses + 3'd1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Read reference
    // ------------------------------------------------------------------------
    localparam [1:0] READ_IDLE = 2'd0;
    localparam [1:0] READ_SAMPLE = 2'd1;
    localparam [1:0] READ_WAIT = 2'd2;
    localparam [1:0] READ_RESPOND = 2'd3;

    logic [       1:0] read_state;
    logic [ADDR_W-1:0] read_addr;
    logic [DATA_W-1:0] expect_rdata;
    logic [       1:0] expect_rresp;
    logic [       2:0] read_requests;
    logic [       2:0] read_responses;
    logic              read_sampling;

    assign read_sampling = (read_state == READ_SAMPLE) || (read_state == READ_WAIT);

    always @(posedge clk) begin
        if (!rst_n) begin
            read_state     <= READ_IDLE;
            read_requests  <= 3'd0;
            read_responses <= 3'd0;
        end else begin
            if (ar_handshake) begin
                read_state    <= READ_SAMPLE;
                read_addr     <= s_axil_araddr;
                read_requests <= read_requests + 3'd1;
            end
            if (read_sampling) begin
                read_state <= rd_ready ? READ_RESPOND : READ_WAIT;
                if (rd_ready) begin
                    expect_rdata <= rd_error ? '0 : rd_data;
                    expect_rresp <= rd_error ? `HLD_RESP_SLVERR : `HLD_RESP_OKAY;
                end
            end
            if (r_handshake) begin
                read_state     <= READ_IDLE;
                read_responses <= read_responses + 3'd1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    always @* begin
        if (!started) assume (!rst_n);
    end

    always @(posedge clk) begin
        // quiet in reset, ready in the first clock after it
        if (started && rst_seen) begin
            assert (!s_axil_awready && !s_axil_wready && !s_axil_arready);
            assert (!s_axil_bvalid && !s_axil_rvalid);
            assert (!wr_en && !rd_start);
        end
        if (started && rst_seen_last && !rst_seen) begin
            assert (s_axil_awready && s_axil_wready && s_axil_arready);
        end

        if (started && !rst_seen) begin
            // one write response per address and data pair, in order
            assert (write_requests - write_responses <= 3'd1);
            assert (s_axil_awready == !aw_held);
            assert (s_axil_wready == !w_held);
            assert (wr_en == write_due);
            if (wr_en) assert (wr_addr == held_addr && wr_data == held_data);
            assert (s_axil_bvalid == performed);
            if (s_axil_bvalid) assert (s_axil_bresp == expect_bresp);

            // one read response per address, in order
            assert (read_requests - read_responses <= 3'd1);
            assert (s_axil_arready == (read_state == READ_IDLE));
            assert (rd_start == (read_state == READ_SAMPLE));
            if (read_sampling) assert (rd_addr == read_addr);
            assert (s_axil_rvalid == (read_state == READ_RESPOND));
            if (s_axil_rvalid)
                assert (s_axil_rdata == expect_rdata && s_axil_rresp == expect_rresp);

            // counts agree with the channel state
            assert ((write_requests - write_responses == 3'd1) == (aw_held && w_held));
            assert ((read_requests - read_responses == 3'd1) == (read_state != READ_IDLE));

            // slave state, to keep the induction short
            if (performed) assert (aw_held && w_held);
            assert (dut.awready_reg == !aw_held && dut.wready_reg == !w_held);
            if (aw_held) assert (dut.aw_addr_reg == held_addr);
            if (w_held) assert (dut.w_data_reg == held_data);
            assert (dut.arready_reg == (read_state == READ_IDLE));
            assert (dut.sample_reg == (read_state == READ_SAMPLE));
            assert (dut.wait_reg == (read_state == READ_WAIT));
        end
    end

    // ------------------------------------------------------------------------
    // Reachability
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (started && !rst_seen) begin
            cover (aw_handshake && !w_handshake && !w_held);
            cover (w_handshake && !aw_handshake && !aw_held);
            cover (aw_handshake && w_handshake);
            cover (s_axil_bvalid && !s_axil_bready && s_axil_bresp == `HLD_RESP_SLVERR);
            cover (read_state == READ_WAIT && rd_ready);
            cover (s_axil_rvalid && s_axil_rresp == `HLD_RESP_SLVERR);
            cover (wr_en && read_state == READ_SAMPLE);
            cover (write_responses == 3'd2 && read_responses == 3'd2);
        end
    end

endmodule
