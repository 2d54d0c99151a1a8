// RAM wrapper checker

module tb_ram_checker #(
    parameter int DEPTH    = 64,
    parameter int WIDTH    = 8,
    parameter bit ONE_PORT = 1'b0,
    parameter int CYCLES   = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checks
);

    localparam int ADDR_W = $clog2(DEPTH);

    logic              rd_en;
    logic [ADDR_W-1:0] rd_addr;
    logic [WIDTH-1:0]  rd_data;
    logic              wr_en;
    logic [ADDR_W-1:0] wr_addr;
    logic [WIDTH-1:0]  wr_data;

    logic [WIDTH-1:0]  ref_mem[DEPTH];
    bit                ref_written[DEPTH];
    logic [WIDTH-1:0]  expected;
    bit                expect_valid;
    int                cycle;

    // Device under test
    generate
        if (ONE_PORT) begin : g_1p
            logic              en;
            logic              we;
            logic [ADDR_W-1:0] addr;

            // A one-port cycle reads the address it writes
            assign en   = rd_en | wr_en;
            assign we   = wr_en;
            assign addr = wr_en ? wr_addr : rd_addr;

            srg_ram_1p #(
                .DEPTH(DEPTH),
                .WIDTH(WIDTH)
            ) u_dut (
                .clk  (clk),
                .en   (en),
                .we   (we),
                .addr (addr),
                .wdata(wr_data),
                .rdata(rd_data)
            );
        end else begin : g_1r1w
            srg_ram_1r1w #(
                .DEPTH(DEPTH),
                .WIDTH(WIDTH)
            ) u_dut (
                .clk    (clk),
                .rd_en  (rd_en),
                .rd_addr(rd_addr),
                .rd_data(rd_data),
                .wr_en  (wr_en),
                .wr_addr(wr_addr),
                .wr_data(wr_data)
            );
        end
    endgenerate

    function automatic logic [WIDTH-1:0] random_word();
        logic [WIDTH-1:0] word = '0;
        for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
            word = (word << 32) | WIDTH'($urandom);
        end
        return word;
    endfunction

    function automatic logic [ADDR_W-1:0] random_addr();
        return ADDR_W'($urandom_range(DEPTH - 1));
    endfunction

    // Half of the random addresses fall in a window of eight words
    function automatic bit narrow_pick();
        return $urandom_range(1) == 0;
    endfunction

    function automatic logic [ADDR_W-1:0] near_addr();
        return ADDR_W'($urandom_range(7) + DEPTH / 2);
    endfunction

    initial begin
        done   = 1'b0;
        errors = 0;
        checks = 0;
        cycle  = 0;
        rd_en  = 1'b0;
        wr_en  = 1'b0;
        expect_valid = 1'b0;
        for (int index = 0; index < DEPTH; index++) begin
            ref_written[index] = 1'b0;
        end
    end

    // Drive and check on every edge
    //
    // The first DEPTH cycles write every word once, reading back behind the
    // writes. The rest are random, with a quarter of the reads on the word
    // written in the same cycle and a small address window to make repeats.
    always @(posedge clk) begin
        if (!done) begin
            if (expect_valid) begin
                checks++;
                if (rd_data !== expected) begin
                    errors++;
                    if (errors <= 10) begin
                        $error("%0dx%0d %s: cycle %0d read %h, expected %h", DEPTH, WIDTH,
                               ONE_PORT ? "1p" : "1r1w", cycle, rd_data, expected);
                    end
                end
            end

            expect_valid = rd_en && ref_written[rd_addr];
            if (rd_en) begin
                expected = ref_mem[rd_addr];
            end
            if (wr_en) begin
                ref_mem[wr_addr]     = wr_data;
                ref_written[wr_addr] = 1'b1;
            end

            cycle++;
            if (cycle >= CYCLES) begin
                done  <= 1'b1;
                rd_en <= 1'b0;
                wr_en <= 1'b0;
            end else if (cycle <= DEPTH) begin
                wr_en   <= 1'b1;
                wr_addr <= ADDR_W'(cycle - 1);
                wr_data <= random_word();
                rd_en   <= !ONE_PORT && cycle > 1;
                rd_addr <= ADDR_W'(cycle - 2);
            end else begin
                logic [ADDR_W-1:0] base;
                logic [ADDR_W-1:0] near;
                logic              collide;
                logic              narrow;
                logic              write;
                logic              read;

                base    = narrow_pick() ? near_addr() : random_addr();
                near    = near_addr();
                collide = ($urandom_range(3) == 0);
                write   = ($urandom_range(2) != 0);
                read    = ONE_PORT ? !write && ($urandom_range(3) != 0) : ($urandom_range(3) != 0);
                narrow  = narrow_pick();
                wr_en   <= write;
                wr_addr <= base;
                wr_data <= random_word();
                rd_en   <= read || (ONE_PORT && write && collide);
                if (collide || ONE_PORT && write) begin
                    rd_addr <= base;
                end else begin
                    rd_addr <= narrow ? near : random_addr();
                end
            end
        end
    end

endmodule
