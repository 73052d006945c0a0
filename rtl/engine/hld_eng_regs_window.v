// ============================================================================
// hld_eng_regs_window.v : engine window reads and coefficient store writes
// ============================================================================

`include "hld_defs.vh"

module hld_eng_regs_window (
    input wire clk,
    input wire rst_n,

    // window read started on the register bus
    input  wire                         read_start,
    input  wire                         read_store,
    input  wire [`HLD_STORE_ADDR_W-1:0] read_addr,
    input  wire [   `HLD_NE_ADDR_W-1:0] read_entry,
    input  wire [                  1:0] read_part,
    output wire                         answer,
    output wire                         answer_error,
    output wire [ `HLD_AXIL_DATA_W-1:0] answer_data,

    // store write accepted on the register bus
    input wire                         write_start,
    input wire [`HLD_STORE_ADDR_W-1:0] write_addr,
    input wire [ `HLD_AXIL_DATA_W-1:0] write_data,

    // coefficient store, held until ack
    output wire                         store_req,
    output wire                         store_wr,
    output wire [`HLD_STORE_ADDR_W-1:0] store_addr,
    output wire [  `HLD_REG_DATA_W-1:0] store_wdata,
    input  wire                         store_ack,
    input  wire [  `HLD_REG_DATA_W-1:0] store_rdata,

    // normal equation window, held until ack
    output wire                      ne_req,
    output wire [`HLD_NE_ADDR_W-1:0] ne_addr,
    input  wire                      ne_ack,
    input  wire [`HLD_NE_DATA_W-1:0] ne_data
);

    // ------------------------------------------------------------------------
    // Sizes and port states
    // ------------------------------------------------------------------------
    localparam DATA_W = `HLD_AXIL_DATA_W;
    localparam STORE_W = `HLD_STORE_ADDR_W;
    localparam NE_ADDR_W = `HLD_NE_ADDR_W;
    localparam NE_DATA_W = `HLD_NE_DATA_W;
    localparam PORT_W = 2;
    localparam PART_W = 2;
    localparam [PORT_W-1:0] PORT_IDLE = 2'd0;
    localparam [PORT_W-1:0] PORT_WRITE = 2'd1;
    localparam [PORT_W-1:0] PORT_READ = 2'd2;

    // Window reads answer within 64 clocks of the request
    localparam WAIT_W = 6;
    localparam [WAIT_W-1:0] WAIT_LAST = 6'd58;

    // Store writes queue in two entries, the head being the one on the port.
    // The register file performs at most one write every three clocks, a read
    // holds the port for four clocks and a write for two, so a third entry is
    // never needed.
    reg                  write_pending_reg;
    reg                  write_pending_next;
    reg  [  STORE_W-1:0] write_addr_reg;
    reg  [  STORE_W-1:0] write_addr_next;
    reg  [   DATA_W-1:0] write_data_reg;
    reg  [   DATA_W-1:0] write_data_next;
    reg                  queued_pending_reg;
    reg                  queued_pending_next;
    reg  [  STORE_W-1:0] queued_addr_reg;
    reg  [  STORE_W-1:0] queued_addr_next;
    reg  [   DATA_W-1:0] queued_data_reg;
    reg  [   DATA_W-1:0] queued_data_next;
    reg  [   PORT_W-1:0] port_reg;
    reg  [   PORT_W-1:0] port_next;

    // a read waits here until it is issued and then until its answer
    reg                  read_wait_reg;
    reg                  read_wait_next;
    reg                  read_store_reg;
    reg                  read_store_next;
    reg                  read_issued_reg;
    reg                  read_issued_next;
    reg  [  STORE_W-1:0] read_addr_reg;
    reg  [  STORE_W-1:0] read_addr_next;
    reg  [NE_ADDR_W-1:0] ne_addr_reg;
    reg  [NE_ADDR_W-1:0] ne_addr_next;
    reg  [   PART_W-1:0] ne_part_reg;
    reg  [   PART_W-1:0] ne_part_next;
    reg  [   WAIT_W-1:0] wait_reg;
    reg  [   WAIT_W-1:0] wait_next;
    reg                  ne_busy_reg;
    reg                  ne_busy_next;
    reg                  store_stale_reg;
    reg                  store_stale_next;
    reg                  ne_stale_reg;
    reg                  ne_stale_next;
    reg                  answer_reg;
    reg                  answer_next;
    reg                  answer_error_reg;
    reg                  answer_error_next;
    reg  [   DATA_W-1:0] answer_data_reg;
    reg  [   DATA_W-1:0] answer_data_next;

    wire                 write_done;
    wire                 ne_go;
    reg  [   DATA_W-1:0] ne_word;

    assign write_done = (port_reg == PORT_WRITE) && store_ack;
    assign ne_go      = read_wait_reg && !read_store_reg && !read_issued_reg && !ne_busy_reg;

    always @* begin
        case (ne_part_reg)
            2'd0:    ne_word = ne_data[31:0];
            2'd1:    ne_word = ne_data[63:32];
            default: ne_word = {{(DATA_W - (NE_DATA_W - 64)) {1'b0}}, ne_data[NE_DATA_W-1:64]};
        endcase
    end

    always @* begin
        write_pending_next  = write_pending_reg;
        write_addr_next     = write_addr_reg;
        write_data_next     = write_data_reg;
        queued_pending_next = queued_pending_reg;
        queued_addr_next    = queued_addr_reg;
        queued_data_next    = queued_data_reg;
        port_next           = port_reg;
        read_wait_next      = read_wait_reg;
        read_store_next     = read_store_reg;
        read_issued_next    = read_issued_reg;
        read_addr_next      = read_addr_reg;
        ne_addr_next        = ne_addr_reg;
        ne_part_next        = ne_part_reg;
        wait_next           = wait_reg + 1'b1;
        ne_busy_next        = ne_busy_reg;
        store_stale_next    = store_stale_reg;
        ne_stale_next       = ne_stale_reg;
        answer_next         = 1'b0;
        answer_error_next   = 1'b0;
        answer_data_next    = answer_data_reg;

        // write queue
        if (write_done) begin
            write_pending_next  = queued_pending_reg;
            write_addr_next     = queued_addr_reg;
            write_data_next     = queued_data_reg;
            queued_pending_next = 1'b0;
        end

        if (write_start && !write_pending_next) begin
            write_pending_next = 1'b1;
            write_addr_next    = write_addr;
            write_data_next    = write_data;
        end else if (write_start) begin
            queued_pending_next = 1'b1;
            queued_addr_next    = write_addr;
            queued_data_next    = write_data;
        end

        // Store port. A waiting read goes first from idle, so writes arriving
        // at the fastest pace cannot starve it, and queued writes then follow
        // each other and the read without an idle clock.
        case (port_reg)
            PORT_IDLE: begin
                if (read_wait_reg && read_store_reg && !read_issued_reg) begin
                    port_next        = PORT_READ;
                    read_issued_next = 1'b1;
                end else if (write_pending_next) begin
                    port_next = PORT_WRITE;
                end
            end
            PORT_WRITE: begin
                if (store_ack && !write_pending_next) begin
                    port_next = PORT_IDLE;
                end
            end
            PORT_READ: begin
                if (store_ack) begin
                    port_next        = write_pending_next ? PORT_WRITE : PORT_IDLE;
                    store_stale_next = 1'b0;
                    if (read_wait_reg && !store_stale_reg) begin
                        read_wait_next   = 1'b0;
                        answer_next      = 1'b1;
                        answer_data_next = store_rdata;
                    end
                end
            end
            default: port_next = PORT_IDLE;
        endcase

        // normal equation port
        if (ne_go) begin
            ne_busy_next     = 1'b1;
            read_issued_next = 1'b1;
        end
        if (ne_busy_reg && ne_ack) begin
            ne_busy_next  = 1'b0;
            ne_stale_next = 1'b0;
            if (read_wait_reg && !read_store_reg && !ne_stale_reg) begin
                read_wait_next   = 1'b0;
                answer_next      = 1'b1;
                answer_data_next = ne_word;
            end
        end

        // A late read is answered with an error and its request runs out
        if (read_wait_reg && (wait_reg == WAIT_LAST) && !answer_next) begin
            read_wait_next    = 1'b0;
            answer_next       = 1'b1;
            answer_error_next = 1'b1;
            answer_data_next  = {DATA_W{1'b0}};
        end

        // An answer still owed to a timed-out read is dropped on arrival
        if (read_start) begin
            store_stale_next = (port_reg == PORT_READ) && !store_ack;
            ne_stale_next    = ne_busy_reg && !ne_ack;
            read_wait_next   = 1'b1;
            read_store_next  = read_store;
            read_issued_next = 1'b0;
            read_addr_next   = read_addr;
            ne_addr_next     = read_entry;
            ne_part_next     = read_part;
            wait_next        = {WAIT_W{1'b0}};
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            write_pending_reg  <= 1'b0;
            write_addr_reg     <= {STORE_W{1'b0}};
            write_data_reg     <= {DATA_W{1'b0}};
            queued_pending_reg <= 1'b0;
            queued_addr_reg    <= {STORE_W{1'b0}};
            queued_data_reg    <= {DATA_W{1'b0}};
            port_reg           <= PORT_IDLE;
            read_wait_reg      <= 1'b0;
            read_store_reg     <= 1'b0;
            read_issued_reg    <= 1'b0;
            read_addr_reg      <= {STORE_W{1'b0}};
            ne_addr_reg        <= {NE_ADDR_W{1'b0}};
            ne_part_reg        <= {PART_W{1'b0}};
            wait_reg           <= {WAIT_W{1'b0}};
            ne_busy_reg        <= 1'b0;
            store_stale_reg    <= 1'b0;
            ne_stale_reg       <= 1'b0;
            answer_reg         <= 1'b0;
            answer_error_reg   <= 1'b0;
            answer_data_reg    <= {DATA_W{1'b0}};
        end else begin
            write_pending_reg  <= write_pending_next;
            write_addr_reg     <= write_addr_next;
            write_data_reg     <= write_data_next;
            queued_pending_reg <= queued_pending_next;
            queued_addr_reg    <= queued_addr_next;
            queued_data_reg    <= queued_data_next;
            port_reg           <= port_next;
            read_wait_reg      <= read_wait_next;
            read_store_reg     <= read_store_next;
            read_issued_reg    <= read_issued_next;
            read_addr_reg      <= read_addr_next;
            ne_addr_reg        <= ne_addr_next;
            ne_part_reg        <= ne_part_next;
            wait_reg           <= wait_next;
            ne_busy_reg        <= ne_busy_next;
            store_stale_reg    <= store_stale_next;
            ne_stale_reg       <= ne_stale_next;
            answer_reg         <= answer_next;
            answer_error_reg   <= answer_error_next;
            answer_data_reg    <= answer_data_next;
        end
    end

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    assign answer       = answer_reg;
    assign answer_error = answer_error_reg;
    assign answer_data  = answer_data_reg;

    assign store_req    = (port_reg != PORT_IDLE);
    assign store_wr     = (port_reg == PORT_WRITE);
    assign store_addr   = (port_reg == PORT_WRITE) ? write_addr_reg : read_addr_reg;
    assign store_wdata  = write_data_reg;

    assign ne_req       = ne_busy_reg;
    assign ne_addr      = ne_addr_reg;

endmodule
