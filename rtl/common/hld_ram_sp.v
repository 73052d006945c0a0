// ============================================================================
// hld_ram_sp.v : single-port RAM wrapper
// ============================================================================

`include "hld_defs.vh"

// Read data appears two clocks after an access: one in the array, one in the
// output register. Write and read share the port.
module hld_ram_sp #(
    parameter ADDR_W = `HLD_RAM_ADDR_W,
    parameter DATA_W = `HLD_RAM_WORD_W
) (
    input  wire              clk,
    input  wire              en,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] addr,
    input  wire [DATA_W-1:0] wr_data,
    output wire [DATA_W-1:0] rd_data
);

    // The array output changes only on a read access, and a write access
    // leaves it unchanged. The output register loads every clock, so read
    // data stays until the next read.
    reg  [DATA_W-1:0] rd_data_reg;
    wire [DATA_W-1:0] array_data;

    always @(posedge clk) begin
        rd_data_reg <= array_data;
    end

    assign rd_data = rd_data_reg;

`ifdef HLD_ASAP7_MACROS

    // ------------------------------------------------------------------------
    // ASAP7 SRAM macro
    // ------------------------------------------------------------------------
    localparam MACRO_ADDR_W = `HLD_RAM_ADDR_W;
    localparam MACRO_DATA_W = `HLD_RAM_WORD_W;

    generate
        if (ADDR_W == MACRO_ADDR_W && DATA_W <= MACRO_DATA_W) begin : g_macro
            wire [MACRO_DATA_W-1:0] macro_wr_data;
            // Padding bits of the macro word are never read back.
            // verilator lint_off UNUSEDSIGNAL
            wire [MACRO_DATA_W-1:0] macro_rd_data;
            // verilator lint_on UNUSEDSIGNAL

            // data padding
            if (DATA_W < MACRO_DATA_W) begin : g_data_pad
                assign macro_wr_data = {{(MACRO_DATA_W - DATA_W) {1'b0}}, wr_data};
            end else begin : g_data_full
                assign macro_wr_data = wr_data;
            end

            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (en),
                .we_in  (wr_en),
                .addr_in(addr),
                .wd_in  (macro_wr_data),
                .rd_out (macro_rd_data)
            );

            assign array_data = macro_rd_data[DATA_W-1:0];
        end else begin : g_no_macro
            hld_ram_sp_shape_is_not_fakeram7_2048x39 u_unsupported_shape ();
        end
    endgenerate

`else

    // ------------------------------------------------------------------------
    // Behavioural array
    // ------------------------------------------------------------------------
    localparam DEPTH = 1 << ADDR_W;

    reg [DATA_W-1:0] mem_reg        [0:DEPTH-1];
    reg [DATA_W-1:0] array_data_reg;

    always @(posedge clk) begin
        if (en) begin
            if (wr_en) begin
                mem_reg[addr] <= wr_data;
            end else begin
                array_data_reg <= mem_reg[addr];
            end
        end
    end

    assign array_data = array_data_reg;

`endif

endmodule
