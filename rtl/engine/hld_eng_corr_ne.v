// ============================================================================
// hld_eng_corr_ne.v : normal equation store and read ports
// ============================================================================

`include "hld_defs.vh"

// Entry k takes RAM words 2k ({exp[3:0], re}) and 2k+1 ({exp[7:4], im}).
// Each RAM clock goes to the store, then port a, then port b. The store
// writes at most 32 words in a row, so the accumulation takes the same
// clocks whatever the reads and a read still answers within its limit.
module hld_eng_corr_ne (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // store of one pass, accumulator q at [96q+95:96q] as {im, re}
    input  wire                                   store_cancel,
    input  wire                                   store_start,
    input  wire [      `HLD_CORR_MAC_COUNT_W-1:0] store_count,
    input  wire [           `HLD_CORR_PASS_W-1:0] store_pass,
    input  wire [`HLD_CORR_MACS*2*`HLD_ACC_W-1:0] acc_bus,
    output wire                                   store_busy,

    // read ports
    input  wire                      ne_a_req,
    input  wire [`HLD_NE_ADDR_W-1:0] ne_a_addr,
    output wire                      ne_a_ack,
    output wire [`HLD_NE_DATA_W-1:0] ne_a_data,
    input  wire                      ne_b_req,
    input  wire [`HLD_NE_ADDR_W-1:0] ne_b_addr,
    output wire                      ne_b_ack,
    output wire [`HLD_NE_DATA_W-1:0] ne_b_data
);

    localparam ADDR_W = `HLD_BUF_ADDR_W;
    localparam DATA_W = `HLD_BUF_DATA_W;
    localparam NE_ADDR_W = `HLD_NE_ADDR_W;
    localparam NE_DATA_W = `HLD_NE_DATA_W;
    localparam ACC_W = `HLD_ACC_W;
    localparam MANT_W = `HLD_NE_MANT_W;
    localparam EXP_W = `HLD_NE_EXP_W;
    localparam HALF_W = MANT_W + EXP_W / 2;
    localparam COUNT_W = `HLD_CORR_MAC_COUNT_W;
    localparam SEL_W = COUNT_W - 1;
    localparam PASS_W = `HLD_CORR_PASS_W;
    localparam NUM_PORTS = 2;
    localparam [EXP_W-1:0] EXP_BIAS = MANT_W - 2;

    // ------------------------------------------------------------------------
    // Block floating point
    // ------------------------------------------------------------------------
    // Returns {exp, im >>> exp, re >>> exp} with the smallest exp >= 0 that
    // puts both mantissas in the signed 32-bit range.
    function [NE_DATA_W-1:0] normalize;
        input [2*ACC_W-1:0] value;
        reg     [ACC_W-1:0] value_re;
        reg     [ACC_W-1:0] value_im;
        reg     [ACC_W-1:0] magnitude;
        reg     [EXP_W-1:0] shift;
        // The shift leaves the top bits as copies of the sign.
        // verilator lint_off UNUSEDSIGNAL
        reg     [ACC_W-1:0] shifted_re;
        reg     [ACC_W-1:0] shifted_im;
        // verilator lint_on UNUSEDSIGNAL
        integer             bit_index;
        begin
            value_re = value[ACC_W-1:0];
            value_im = value[2*ACC_W-1:ACC_W];
            magnitude = (value_re ^ {ACC_W{value_re[ACC_W-1]}})
                      | (value_im ^ {ACC_W{value_im[ACC_W-1]}});
            shift = {EXP_W{1'b0}};
            for (bit_index = MANT_W - 1; bit_index < ACC_W - 1; bit_index = bit_index + 1) begin
                if (magnitude[bit_index]) begin
                    shift = bit_index[EXP_W-1:0] - EXP_BIAS;
                end
            end
            shifted_re = $signed(value_re) >>> shift;
            shifted_im = $signed(value_im) >>> shift;
            normalize  = {shift, shifted_im[MANT_W-1:0], shifted_re[MANT_W-1:0]};
        end
    endfunction

    // ------------------------------------------------------------------------
    // Store pipeline: select, normalize, two word writes
    // ------------------------------------------------------------------------
    reg  [  COUNT_W-1:0] issue_q_reg;
    reg  [  COUNT_W-1:0] count_reg;
    reg  [   PASS_W-1:0] pass_reg;
    reg                  sel_valid_reg;
    reg  [    SEL_W-1:0] sel_q_reg;
    reg  [  2*ACC_W-1:0] sel_acc_reg;
    reg                  norm_valid_reg;
    reg  [    SEL_W-1:0] norm_q_reg;
    reg                  norm_half_reg;
    reg  [NE_DATA_W-1:0] norm_reg;

    wire                 write_grant;
    wire                 norm_take = !norm_valid_reg || (write_grant && norm_half_reg);
    wire                 issue_more = (issue_q_reg < count_reg);

    always @(posedge clk) begin
        if (!rst_n || clear || store_cancel) begin
            issue_q_reg    <= {COUNT_W{1'b0}};
            count_reg      <= {COUNT_W{1'b0}};
            pass_reg       <= {PASS_W{1'b0}};
            sel_valid_reg  <= 1'b0;
            sel_q_reg      <= {SEL_W{1'b0}};
            norm_valid_reg <= 1'b0;
            norm_q_reg     <= {SEL_W{1'b0}};
            norm_half_reg  <= 1'b0;
        end else if (store_start) begin
            issue_q_reg   <= {COUNT_W{1'b0}};
            count_reg     <= store_count;
            pass_reg      <= store_pass;
            sel_valid_reg <= 1'b0;
        end else begin
            if (norm_take) begin
                norm_valid_reg <= sel_valid_reg;
                norm_q_reg     <= sel_q_reg;
                norm_half_reg  <= 1'b0;
                sel_valid_reg  <= issue_more;
                sel_q_reg      <= issue_q_reg[SEL_W-1:0];
                if (issue_more) begin
                    issue_q_reg <= issue_q_reg + 1'b1;
                end
            end else if (write_grant) begin
                norm_half_reg <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (norm_take) begin
            norm_reg    <= normalize(sel_acc_reg);
            sel_acc_reg <= acc_bus[2*ACC_W*issue_q_reg[SEL_W-1:0]+:2*ACC_W];
        end
    end

    assign store_busy = issue_more || sel_valid_reg || norm_valid_reg;

    // ------------------------------------------------------------------------
    // Read requests
    // ------------------------------------------------------------------------
    // Per port: pending words to issue, then in flight until the ack clock.
    reg  [NUM_PORTS-1:0] pend_reg;
    reg  [NUM_PORTS-1:0] word_reg;
    reg  [NUM_PORTS-1:0] flight_reg;
    reg  [NUM_PORTS-1:0] ack_reg;
    reg  [NE_ADDR_W-1:0] addr_a_reg;
    reg  [NE_ADDR_W-1:0] addr_b_reg;

    wire [NUM_PORTS-1:0] req = {ne_b_req, ne_a_req};
    wire [NUM_PORTS-1:0] port_free = ~(pend_reg | flight_reg | ack_reg);
    wire                 grant_a = pend_reg[0] && !norm_valid_reg;
    wire                 grant_b = pend_reg[1] && !norm_valid_reg && !pend_reg[0];
    wire [NUM_PORTS-1:0] grant = {grant_b, grant_a};
    wire [NUM_PORTS-1:0] last_word = grant & word_reg;

    assign write_grant = norm_valid_reg;

    // ------------------------------------------------------------------------
    // Read data tags, two clocks behind the access
    // ------------------------------------------------------------------------
    reg  [NUM_PORTS-1:0] tag1_port_reg;
    reg                  tag1_word_reg;
    reg  [NUM_PORTS-1:0] tag2_port_reg;
    reg                  tag2_word_reg;

    // The engine reset drops the request of the solver port only. The window
    // port belongs to software and is answered through the engine reset.
    wire [NUM_PORTS-1:0] port_keep;
    wire [NUM_PORTS-1:0] port_acked;

    assign port_keep  = clear ? 2'b10 : 2'b11;
    assign port_acked = tag2_port_reg & {NUM_PORTS{tag2_word_reg}};

    always @(posedge clk) begin
        if (!rst_n) begin
            pend_reg      <= {NUM_PORTS{1'b0}};
            word_reg      <= {NUM_PORTS{1'b0}};
            flight_reg    <= {NUM_PORTS{1'b0}};
            ack_reg       <= {NUM_PORTS{1'b0}};
            tag1_port_reg <= {NUM_PORTS{1'b0}};
            tag1_word_reg <= 1'b0;
            tag2_port_reg <= {NUM_PORTS{1'b0}};
            tag2_word_reg <= 1'b0;
        end else begin
            pend_reg      <= ((pend_reg & ~last_word) | (req & port_free)) & port_keep;
            word_reg      <= ((word_reg ^ grant) & ~(req & port_free)) & port_keep;
            flight_reg    <= (flight_reg | last_word) & ~port_acked & port_keep;
            ack_reg       <= port_acked & port_keep;
            tag1_port_reg <= grant & port_keep;
            tag1_word_reg <= |(grant & word_reg);
            tag2_port_reg <= tag1_port_reg & port_keep;
            tag2_word_reg <= tag1_word_reg;
        end
    end

    always @(posedge clk) begin
        if (req[0] && port_free[0]) begin
            addr_a_reg <= ne_a_addr;
        end
        if (req[1] && port_free[1]) begin
            addr_b_reg <= ne_b_addr;
        end
    end

    // ------------------------------------------------------------------------
    // RAM
    // ------------------------------------------------------------------------
    wire              ram_en = grant_a || grant_b || write_grant;
    wire              ram_wr = write_grant;
    reg  [ADDR_W-1:0] ram_addr;
    reg  [DATA_W-1:0] ram_wdata;
    // The three spare bits of each word are written as zero.
    // verilator lint_off UNUSEDSIGNAL
    wire [DATA_W-1:0] ram_rdata;
    // verilator lint_on UNUSEDSIGNAL

    always @* begin
        if (grant_a) begin
            ram_addr = {addr_a_reg, word_reg[0]};
        end else if (grant_b) begin
            ram_addr = {addr_b_reg, word_reg[1]};
        end else begin
            ram_addr = {pass_reg, norm_q_reg, norm_half_reg};
        end
        if (norm_half_reg) begin
            ram_wdata = {
                {(DATA_W - HALF_W) {1'b0}},
                norm_reg[NE_DATA_W-1:NE_DATA_W-EXP_W/2],
                norm_reg[2*MANT_W-1:MANT_W]
            };
        end else begin
            ram_wdata = {
                {(DATA_W - HALF_W) {1'b0}},
                norm_reg[2*MANT_W+EXP_W/2-1:2*MANT_W],
                norm_reg[MANT_W-1:0]
            };
        end
    end

    hld_ram_sp #(
        .ADDR_W(ADDR_W),
        .DATA_W(DATA_W)
    ) u_ram (
        .clk    (clk),
        .en     (ram_en),
        .wr_en  (ram_wr),
        .addr   (ram_addr),
        .wr_data(ram_wdata),
        .rd_data(ram_rdata)
    );

    // ------------------------------------------------------------------------
    // Read data
    // ------------------------------------------------------------------------
    reg [2*HALF_W-1:0] data_a_reg;
    reg [2*HALF_W-1:0] data_b_reg;

    always @(posedge clk) begin
        if (tag2_port_reg[0]) begin
            if (tag2_word_reg) begin
                data_a_reg[2*HALF_W-1:HALF_W] <= ram_rdata[HALF_W-1:0];
            end else begin
                data_a_reg[HALF_W-1:0] <= ram_rdata[HALF_W-1:0];
            end
        end
        if (tag2_port_reg[1]) begin
            if (tag2_word_reg) begin
                data_b_reg[2*HALF_W-1:HALF_W] <= ram_rdata[HALF_W-1:0];
            end else begin
                data_b_reg[HALF_W-1:0] <= ram_rdata[HALF_W-1:0];
            end
        end
    end

    // halves are {exp[3:0], re} and {exp[7:4], im}
    assign ne_a_ack = ack_reg[0];
    assign ne_b_ack = ack_reg[1];
    assign ne_a_data = {
        data_a_reg[2*HALF_W-1:2*HALF_W-4],
        data_a_reg[HALF_W-1:HALF_W-4],
        data_a_reg[HALF_W+MANT_W-1:HALF_W],
        data_a_reg[MANT_W-1:0]
    };
    assign ne_b_data = {
        data_b_reg[2*HALF_W-1:2*HALF_W-4],
        data_b_reg[HALF_W-1:HALF_W-4],
        data_b_reg[HALF_W+MANT_W-1:HALF_W],
        data_b_reg[MANT_W-1:0]
    };

endmodule
