// ============================================================================
// hld_eng_solver_reader.v : solver row read addresses and read tags
// ============================================================================

`include "hld_defs.vh"

module hld_eng_solver_reader (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // row to read
    input wire                        setup,
    input wire                        issue,
    input wire                        phase_factor,
    input wire                        phase_forward,
    input wire                        loading,
    input wire [`HLD_NUM_BASIS_W-1:0] row,
    input wire [`HLD_NUM_BASIS_W-1:0] col,
    input wire [`HLD_NUM_BASIS_W-1:0] last_index,
    input wire [  `HLD_NE_ADDR_W-1:0] diag,
    input wire [  `HLD_NE_ADDR_W-1:0] na,

    // working RAM reads
    output reg                        read_en,
    output reg  [`HLD_RAM_ADDR_W-1:0] read_addr,
    output reg                        read_last,
    output wire                       read_busy,
    output wire [ `HLD_NE_ADDR_W-1:0] extra_addr,

    // read data routing
    output wire                          read_dot,
    output wire                          read_extra,
    output wire                          read_cache,
    output wire                          read_comp,
    output wire [`HLD_BASIS_INDEX_W-1:0] read_slot
);

    // ------------------------------------------------------------------------
    // Widths and constants
    // ------------------------------------------------------------------------
    localparam NE_W = `HLD_NE_ADDR_W;
    localparam NUM_BASIS_W = `HLD_NUM_BASIS_W;
    localparam INDEX_W = `HLD_BASIS_INDEX_W;
    localparam ADDR_PAD = NE_W - NUM_BASIS_W;
    localparam RAM_ADDR_W = `HLD_RAM_ADDR_W;
    localparam KIND_W = 2;
    localparam READ_LAT = 2;

    // data kinds of a row read
    localparam [KIND_W-1:0] KIND_DOT = 2'd0;
    localparam [KIND_W-1:0] KIND_CACHE = 2'd1;
    localparam [KIND_W-1:0] KIND_EXTRA = 2'd2;

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------
    reg [NUM_BASIS_W-1:0] pair_reg;
    reg [NUM_BASIS_W-1:0] pair_next;
    reg                   comp_reg;
    reg                   comp_next;
    reg [       NE_W-1:0] addr_reg;
    reg [       NE_W-1:0] addr_next;
    reg [       NE_W-1:0] extra_reg;
    reg [       NE_W-1:0] extra_next;
    reg                   has_extra_reg;
    reg                   has_extra_next;
    reg                   unit_stride_reg;
    reg                   unit_stride_next;
    reg [NUM_BASIS_W-1:0] pairs_reg;
    reg [NUM_BASIS_W-1:0] pairs_next;
    reg [    INDEX_W-1:0] slot_reg;
    reg [    INDEX_W-1:0] slot_next;
    reg [     KIND_W-1:0] kind_reg;
    reg [     KIND_W-1:0] kind_next;

    // read pipeline
    reg [   READ_LAT-1:0] rd_valid_reg;
    reg [     KIND_W-1:0] rd_kind_reg      [0:READ_LAT-1];
    reg [   READ_LAT-1:0] rd_comp_reg;
    reg [    INDEX_W-1:0] rd_slot_reg      [0:READ_LAT-1];

    // ------------------------------------------------------------------------
    // Next state
    // ------------------------------------------------------------------------
    always @* begin
        pair_next        = pair_reg;
        comp_next        = comp_reg;
        addr_next        = addr_reg;
        extra_next       = extra_reg;
        has_extra_next   = has_extra_reg;
        unit_stride_next = unit_stride_reg;
        pairs_next       = pairs_reg;
        slot_next        = slot_reg;
        kind_next        = kind_reg;

        read_en          = 1'b0;
        read_addr        = {RAM_ADDR_W{1'b0}};
        read_last        = 1'b0;

        // --------------------------------------------------------------------
        // Row read setup. In the factor, col is the column j and row the
        // row i. The cache holds row j of L, then w and x.
        // --------------------------------------------------------------------
        if (setup) begin
            pair_next = {NUM_BASIS_W{1'b0}};
            comp_next = 1'b0;
            if (phase_factor) begin
                unit_stride_next = 1'b0;
                slot_next        = {INDEX_W{1'b0}};
                has_extra_next   = 1'b1;
                pairs_next       = col;
                extra_next       = diag + {{ADDR_PAD{1'b0}}, row - col};
                if (loading) begin
                    kind_next  = KIND_CACHE;
                    addr_next  = {{ADDR_PAD{1'b0}}, col};
                    extra_next = diag;
                end else begin
                    kind_next = KIND_DOT;
                    addr_next = {{ADDR_PAD{1'b0}}, row};
                end
            end else if (phase_forward) begin
                unit_stride_next = 1'b0;
                slot_next        = {INDEX_W{1'b0}};
                has_extra_next   = 1'b1;
                pairs_next       = row;
                kind_next        = KIND_DOT;
                addr_next        = {{ADDR_PAD{1'b0}}, row};
                extra_next       = na + {{ADDR_PAD{1'b0}}, row};
            end else begin
                unit_stride_next = 1'b1;
                slot_next        = row[INDEX_W-1:0] + 1'b1;
                has_extra_next   = 1'b0;
                pairs_next       = last_index - row;
                kind_next        = KIND_DOT;
                addr_next        = diag + 1'b1;
            end
        end

        // pairs of words, then the extra entry
        if (issue) begin
            comp_next = ~comp_reg;
            if (pair_reg != pairs_reg) begin
                read_en   = 1'b1;
                read_addr = {addr_reg, comp_reg};
                if (comp_reg) begin
                    pair_next = pair_reg + 1'b1;
                    slot_next = slot_reg + 1'b1;
                    addr_next = unit_stride_reg ? addr_reg + 1'b1 :
                        addr_reg + {{ADDR_PAD{1'b0}}, last_index - pair_reg};
                end
            end else if (has_extra_reg) begin
                read_en   = 1'b1;
                read_addr = {extra_reg, comp_reg};
                if (comp_reg) begin
                    read_last = 1'b1;
                end
            end else begin
                read_last = 1'b1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Control registers
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n) begin
            pair_reg        <= {NUM_BASIS_W{1'b0}};
            comp_reg        <= 1'b0;
            addr_reg        <= {NE_W{1'b0}};
            extra_reg       <= {NE_W{1'b0}};
            has_extra_reg   <= 1'b0;
            unit_stride_reg <= 1'b0;
            pairs_reg       <= {NUM_BASIS_W{1'b0}};
            slot_reg        <= {INDEX_W{1'b0}};
            kind_reg        <= KIND_DOT;
            rd_valid_reg    <= {READ_LAT{1'b0}};
        end else begin
            pair_reg        <= pair_next;
            comp_reg        <= comp_next;
            addr_reg        <= addr_next;
            extra_reg       <= extra_next;
            has_extra_reg   <= has_extra_next;
            unit_stride_reg <= unit_stride_next;
            pairs_reg       <= pairs_next;
            slot_reg        <= slot_next;
            kind_reg        <= kind_next;
            rd_valid_reg    <= {rd_valid_reg[0], read_en & ~clear};
        end
    end

    // ------------------------------------------------------------------------
    // Read tags
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        rd_kind_reg[0] <= kind_reg;
        rd_kind_reg[1] <= rd_kind_reg[0];
        rd_slot_reg[0] <= (has_extra_reg && pair_reg == pairs_reg) ? {INDEX_W{1'b0}} : slot_reg;
        rd_slot_reg[1] <= rd_slot_reg[0];
        rd_comp_reg    <= {rd_comp_reg[0], comp_reg};

        if (issue && pair_reg == pairs_reg) begin
            rd_kind_reg[0] <= KIND_EXTRA;
        end
    end

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    assign read_busy  = |rd_valid_reg;
    assign extra_addr = extra_reg;
    assign read_dot   = rd_valid_reg[1] && rd_kind_reg[1] == KIND_DOT;
    assign read_extra = rd_valid_reg[1] && rd_kind_reg[1] == KIND_EXTRA;
    assign read_cache = rd_valid_reg[1] && rd_kind_reg[1] == KIND_CACHE;
    assign read_comp  = rd_comp_reg[1];
    assign read_slot  = rd_slot_reg[1];

endmodule
