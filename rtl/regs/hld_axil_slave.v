// ============================================================================
// hld_axil_slave.v : AXI4-Lite slave with one access per channel
// ============================================================================

`include "hld_defs.vh"

module hld_axil_slave (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite slave
    input  wire [`HLD_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [`HLD_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    output wire [                 1:0] s_axil_bresp,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    input  wire [`HLD_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    output wire [`HLD_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,

    // register write, performed in the clock wr_en is high
    output wire                        wr_en,
    output wire [`HLD_AXIL_ADDR_W-1:0] wr_addr,
    output wire [`HLD_AXIL_DATA_W-1:0] wr_data,
    input  wire                        wr_error,

    // register read, sampled one clock after the AR handshake or later
    // while rd_ready is low
    output wire [`HLD_AXIL_ADDR_W-1:0] rd_addr,
    output wire                        rd_start,
    input  wire                        rd_ready,
    input  wire [`HLD_AXIL_DATA_W-1:0] rd_data,
    input  wire                        rd_error
);

    localparam ADDR_W = `HLD_AXIL_ADDR_W;
    localparam DATA_W = `HLD_AXIL_DATA_W;

    // ------------------------------------------------------------------------
    // Write channels
    // ------------------------------------------------------------------------
    reg               awready_reg;
    reg               awready_next;
    reg  [ADDR_W-1:0] aw_addr_reg;
    reg  [ADDR_W-1:0] aw_addr_next;
    reg               wready_reg;
    reg               wready_next;
    reg  [DATA_W-1:0] w_data_reg;
    reg  [DATA_W-1:0] w_data_next;
    reg               bvalid_reg;
    reg               bvalid_next;
    reg  [       1:0] bresp_reg;
    reg  [       1:0] bresp_next;

    wire              aw_handshake;
    wire              w_handshake;
    wire              b_handshake;
    wire              write_fire;

    // The ready registers leave reset at their idle value of 1, so a run
    // register holds the readies low until the first clock after rst_n.
    reg               run_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            run_reg <= 1'b0;
        end else begin
            run_reg <= 1'b1;
        end
    end

    assign aw_handshake = s_axil_awvalid && awready_reg && run_reg;
    assign w_handshake  = s_axil_wvalid && wready_reg && run_reg;
    assign b_handshake  = bvalid_reg && s_axil_bready;

    // Address and data both held, response not yet raised
    assign write_fire   = !awready_reg && !wready_reg && !bvalid_reg;

    always @* begin
        awready_next = awready_reg;
        aw_addr_next = aw_addr_reg;
        wready_next  = wready_reg;
        w_data_next  = w_data_reg;
        bvalid_next  = bvalid_reg;
        bresp_next   = bresp_reg;

        if (aw_handshake) begin
            awready_next = 1'b0;
            aw_addr_next = s_axil_awaddr;
        end

        if (w_handshake) begin
            wready_next = 1'b0;
            w_data_next = s_axil_wdata;
        end

        if (write_fire) begin
            bvalid_next = 1'b1;
            bresp_next  = wr_error ? `HLD_RESP_SLVERR : `HLD_RESP_OKAY;
        end

        if (b_handshake) begin
            bvalid_next  = 1'b0;
            awready_next = 1'b1;
            wready_next  = 1'b1;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            awready_reg <= 1'b1;
            aw_addr_reg <= {ADDR_W{1'b0}};
            wready_reg  <= 1'b1;
            w_data_reg  <= {DATA_W{1'b0}};
            bvalid_reg  <= 1'b0;
            bresp_reg   <= `HLD_RESP_OKAY;
        end else begin
            awready_reg <= awready_next;
            aw_addr_reg <= aw_addr_next;
            wready_reg  <= wready_next;
            w_data_reg  <= w_data_next;
            bvalid_reg  <= bvalid_next;
            bresp_reg   <= bresp_next;
        end
    end

    assign wr_en   = write_fire;
    assign wr_addr = aw_addr_reg;
    assign wr_data = w_data_reg;

    // ------------------------------------------------------------------------
    // Read channels
    // ------------------------------------------------------------------------
    reg               arready_reg;
    reg               arready_next;
    reg  [ADDR_W-1:0] ar_addr_reg;
    reg  [ADDR_W-1:0] ar_addr_next;
    reg               sample_reg;
    reg               sample_next;
    reg               wait_reg;
    reg               wait_next;
    reg               rvalid_reg;
    reg               rvalid_next;
    reg  [DATA_W-1:0] rdata_reg;
    reg  [DATA_W-1:0] rdata_next;
    reg  [       1:0] rresp_reg;
    reg  [       1:0] rresp_next;

    wire              ar_handshake;
    wire              r_handshake;

    assign ar_handshake = s_axil_arvalid && arready_reg && run_reg;
    assign r_handshake  = rvalid_reg && s_axil_rready;

    always @* begin
        arready_next = arready_reg;
        ar_addr_next = ar_addr_reg;
        sample_next  = 1'b0;
        wait_next    = wait_reg;
        rvalid_next  = rvalid_reg;
        rdata_next   = rdata_reg;
        rresp_next   = rresp_reg;

        if (ar_handshake) begin
            arready_next = 1'b0;
            ar_addr_next = s_axil_araddr;
            sample_next  = 1'b1;
        end

        if ((sample_reg || wait_reg) && !rd_ready) begin
            wait_next = 1'b1;
        end

        if ((sample_reg || wait_reg) && rd_ready) begin
            wait_next   = 1'b0;
            rvalid_next = 1'b1;
            rdata_next  = rd_error ? {DATA_W{1'b0}} : rd_data;
            rresp_next  = rd_error ? `HLD_RESP_SLVERR : `HLD_RESP_OKAY;
        end

        if (r_handshake) begin
            rvalid_next  = 1'b0;
            arready_next = 1'b1;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            arready_reg <= 1'b1;
            ar_addr_reg <= {ADDR_W{1'b0}};
            sample_reg  <= 1'b0;
            wait_reg    <= 1'b0;
            rvalid_reg  <= 1'b0;
            rdata_reg   <= {DATA_W{1'b0}};
            rresp_reg   <= `HLD_RESP_OKAY;
        end else begin
            arready_reg <= arready_next;
            ar_addr_reg <= ar_addr_next;
            sample_reg  <= sample_next;
            wait_reg    <= wait_next;
            rvalid_reg  <= rvalid_next;
            rdata_reg   <= rdata_next;
            rresp_reg   <= rresp_next;
        end
    end

    assign rd_addr        = ar_addr_reg;
    assign rd_start       = sample_reg;

    // ------------------------------------------------------------------------
    // Port outputs
    // ------------------------------------------------------------------------
    assign s_axil_awready = run_reg && awready_reg;
    assign s_axil_wready  = run_reg && wready_reg;
    assign s_axil_bvalid  = bvalid_reg;
    assign s_axil_bresp   = bresp_reg;
    assign s_axil_arready = run_reg && arready_reg;
    assign s_axil_rvalid  = rvalid_reg;
    assign s_axil_rdata   = rdata_reg;
    assign s_axil_rresp   = rresp_reg;

endmodule
