// Interleaver unit testbench

`include "srg_defs.vh"

module tb_ileave;

    localparam int CODE_W = `SRG_XCODE_W;
    localparam int IDX_W = `SRG_XCODE_IDX_W;
    localparam int LANES = `SRG_LANES;
    localparam int WORD_LLRS = `SRG_XC_LLRS;
    localparam int NMAX = `SRG_NMAX;
    localparam int ADDR_W = `SRG_XC_ADDR_W;
    localparam int DM_ADDR_W = `SRG_DM_ADDR_W;
    localparam longint WATCHDOG = 2000000;

    logic                      clk = 1'b0;
    logic                      rst_n = 1'b0;
    logic                      eq_ctx = 1'b0;
    logic [    `SRG_HDR_W-1:0] eq_hdr = '0;
    logic                      xe_rd_en = 1'b0;
    logic [`SRG_XC_ADDR_W-1:0] xe_rd_addr = '0;
    wire  [`SRG_XC_DATA_W-1:0] xe_rd_data;
    logic                      xe_wr_en = 1'b0;
    logic [`SRG_XC_ADDR_W-1:0] xe_wr_addr = '0;
    logic [`SRG_XC_DATA_W-1:0] xe_wr_data = '0;
    logic                      dec_ctx = 1'b1;
    logic [    `SRG_HDR_W-1:0] dec_hdr = '0;
    logic                      dec_abort = 1'b0;
    logic                      xd_rd_en = 1'b0;
    logic [`SRG_DM_ADDR_W-1:0] xd_rd_addr = '0;
    wire  [  LANES*CODE_W-1:0] xd_rd_data;
    logic                      xd_wr_en = 1'b0;
    logic [`SRG_DM_ADDR_W-1:0] xd_wr_addr = '0;
    logic [  LANES*CODE_W-1:0] xd_wr_data = '0;

    always #5 clk = ~clk;

    srg_ileave u_dut (
        .clk       (clk),
        .rst_n     (rst_n),
        .eq_ctx    (eq_ctx),
        .eq_hdr    (eq_hdr),
        .xe_rd_en  (xe_rd_en),
        .xe_rd_addr(xe_rd_addr),
        .xe_rd_data(xe_rd_data),
        .xe_wr_en  (xe_wr_en),
        .xe_wr_addr(xe_wr_addr),
        .xe_wr_data(xe_wr_data),
        .dec_ctx   (dec_ctx),
        .dec_hdr   (dec_hdr),
        .dec_abort (dec_abort),
        .xd_rd_en  (xd_rd_en),
        .xd_rd_addr(xd_rd_addr),
        .xd_rd_data(xd_rd_data),
        .xd_wr_en  (xd_wr_en),
        .xd_wr_addr(xd_wr_addr),
        .xd_wr_data(xd_wr_data)
    );

    // Random numbers, the same in every simulator
    int unsigned rng_state;

    function automatic int unsigned rand32();
        rng_state = rng_state ^ (rng_state << 13);
        rng_state = rng_state ^ (rng_state >> 17);
        rng_state = rng_state ^ (rng_state << 5);
        return rng_state;
    endfunction

    function automatic int rand_below(int limit);
        return int'(rand32() % $unsigned(limit));
    endfunction

    // Frame of each context
    int ctx_zdiv[2];
    int ctx_nb  [2];
    int ctx_ilv [2];

    function automatic logic [31:0] hdr_word(int zdiv, int nb, int ilv);
        logic [31:0] word;
        word = '0;
        word[`SRG_HDR_ZDIV] = zdiv[3:0];
        word[`SRG_HDR_NB] = nb[6:0];
        word[`SRG_HDR_MB] = 5'd1;
        word[`SRG_HDR_ILV] = ilv[1:0];
        word[`SRG_HDR_SCALE] = 5'd8;
        word[`SRG_HDR_NENT] = 9'd1;
        return word;
    endfunction

    function automatic int frame_n(int ctx);
        return ctx_nb[ctx] * ctx_zdiv[ctx] * 32;
    endfunction

    // Transmitted position of codeword bit v, straight from the definition
    function automatic int pi_pos(int ctx, int v);
        int columns;
        int rows;
        columns = (1 << ctx_ilv[ctx]) * ctx_zdiv[ctx];
        rows    = frame_n(ctx) / columns;
        return (v % columns) * rows + v / columns;
    endfunction

    // Codeword bit in lane p of decoder word a
    function automatic int dec_bit(int ctx, int a, int p);
        int z;
        int k;
        z = ctx_zdiv[ctx] * 32;
        k = z / LANES;
        return (a / k) * z + (a % k) + k * p;
    endfunction

    // Context of each side as the tasks see it, ahead of the driven ports
    int                            side_eq_ctx = 0;
    int                            side_dec_ctx = 1;

    // Expected contents of each context in transmitted order, -1 unknown
    int                            model               [2] [NMAX];

    // Reads in flight, checked two cycles after the request
    logic                          eq_pipe_valid       [2];
    logic   [WORD_LLRS*CODE_W-1:0] eq_pipe_data        [2];
    logic   [       WORD_LLRS-1:0] eq_pipe_known       [2];
    logic                          dec_pipe_valid;
    logic   [    LANES*CODE_W-1:0] dec_pipe_data;
    logic   [           LANES-1:0] dec_pipe_known;

    // Decoder accesses in the interleaver's stage, reaching the RAMs at the next edge
    logic                          dec_stage_rd = 1'b0;
    int                            dec_stage_rd_ctx;
    logic   [       DM_ADDR_W-1:0] dec_stage_rd_addr;
    logic                          dec_stage_wr = 1'b0;
    int                            dec_stage_wr_ctx;
    logic   [       DM_ADDR_W-1:0] dec_stage_wr_addr;
    logic   [    LANES*CODE_W-1:0] dec_stage_wr_data;
    string                         phase = "reset";
    int                            checks = 0;
    int                            collisions = 0;
    int                            dec_after_write = 0;
    int                            dropped = 0;
    int                            errors = 0;
    longint                        cycle = 0;

    // Model the RAMs at each clock edge
    //
    // Equalizer accesses reach the RAMs at the edge that samples them and
    // decoder accesses one edge later. A read returns the contents before
    // the writes of its own edge.
    always @(posedge clk) begin
        logic [WORD_LLRS*CODE_W-1:0] eq_expect;
        logic [       WORD_LLRS-1:0] eq_known;
        logic [    LANES*CODE_W-1:0] dec_expect;
        logic [           LANES-1:0] dec_known;
        int                          position;
        int                          value;

        cycle <= cycle + 1;
        if (cycle > WATCHDOG) begin
            $fatal(1, "tb_ileave: watchdog at cycle %0d", cycle);
        end

        // Check reads issued two edges ago
        if (eq_pipe_valid[1]) begin
            for (int r = 0; r < WORD_LLRS; r++) begin
                if (eq_pipe_known[1][r]) begin
                    checks++;
                    if (xe_rd_data[r*CODE_W+:CODE_W] !== eq_pipe_data[1][r*CODE_W+:CODE_W]) begin
                        errors++;
                        if (errors < 20) begin
                            $error("tb_ileave: %s, eq read ctx %0d llr %0d got %0d expected %0d",
                                   phase, eq_ctx, r, xe_rd_data[r*CODE_W+:CODE_W],
                                   eq_pipe_data[1][r*CODE_W+:CODE_W]);
                        end
                    end
                end
            end
        end
        if (dec_pipe_valid) begin
            for (int p = 0; p < LANES; p++) begin
                if (dec_pipe_known[p]) begin
                    checks++;
                    if (xd_rd_data[p*CODE_W+:CODE_W] !== dec_pipe_data[p*CODE_W+:CODE_W]) begin
                        errors++;
                        if (errors < 20) begin
                            $error("tb_ileave: %s, dec read ctx %0d lane %0d got %0d expected %0d",
                                   phase, dec_ctx, p, xd_rd_data[p*CODE_W+:CODE_W],
                                   dec_pipe_data[p*CODE_W+:CODE_W]);
                        end
                    end
                end
            end
        end
        eq_pipe_valid[1] = eq_pipe_valid[0];
        eq_pipe_data[1] = eq_pipe_data[0];
        eq_pipe_known[1] = eq_pipe_known[0];

        // Expect the contents before this edge's writes
        eq_expect = '0;
        eq_known = '0;
        dec_expect = '0;
        dec_known = '0;
        if (rst_n && xe_rd_en) begin
            for (int r = 0; r < WORD_LLRS; r++) begin
                value = model[eq_ctx][int'(xe_rd_addr)*WORD_LLRS+r];
                eq_known[r] = (value >= 0);
                eq_expect[r*CODE_W+:CODE_W] = value[CODE_W-1:0];
            end
        end
        if (rst_n && dec_stage_rd) begin
            for (int p = 0; p < LANES; p++) begin
                position =
                    pi_pos(dec_stage_rd_ctx, dec_bit(dec_stage_rd_ctx, int'(dec_stage_rd_addr), p));
                value = model[dec_stage_rd_ctx][position];
                dec_known[p] = (value >= 0);
                dec_expect[p*CODE_W+:CODE_W] = value[CODE_W-1:0];
            end
        end
        eq_pipe_valid[0] = rst_n && xe_rd_en;
        eq_pipe_data[0]  = eq_expect;
        eq_pipe_known[0] = eq_known;
        dec_pipe_valid   = rst_n && dec_stage_rd;
        dec_pipe_data    = dec_expect;
        dec_pipe_known   = dec_known;

        // Count reads that meet a write of the same word
        if (rst_n && xe_rd_en && xe_wr_en && xe_rd_addr == xe_wr_addr) begin
            collisions++;
        end
        if (rst_n && dec_stage_rd && dec_stage_wr && dec_stage_rd_ctx == dec_stage_wr_ctx &&
            dec_stage_rd_addr == dec_stage_wr_addr) begin
            collisions++;
        end
        if (rst_n && xd_rd_en && dec_stage_wr && dec_stage_wr_ctx == int'(dec_ctx) &&
            xd_rd_addr == dec_stage_wr_addr) begin
            dec_after_write++;
        end

        // Apply the equalizer write of this edge and the staged decoder write
        if (rst_n && xe_wr_en) begin
            for (int r = 0; r < WORD_LLRS; r++) begin
                model[eq_ctx][int'(xe_wr_addr)*WORD_LLRS+r] = int'(xe_wr_data[r*CODE_W+:CODE_W]);
            end
        end
        if (rst_n && dec_stage_wr) begin
            for (int p = 0; p < LANES; p++) begin
                position =
                    pi_pos(dec_stage_wr_ctx, dec_bit(dec_stage_wr_ctx, int'(dec_stage_wr_addr), p));
                model[dec_stage_wr_ctx][position] = int'(dec_stage_wr_data[p*CODE_W+:CODE_W]);
            end
        end

        // Stage this edge's decoder accesses, dropping a write under an abort
        if (rst_n && xd_wr_en && dec_abort) begin
            dropped++;
        end
        dec_stage_rd      = rst_n && xd_rd_en;
        dec_stage_rd_ctx  = int'(dec_ctx);
        dec_stage_rd_addr = xd_rd_addr;
        dec_stage_wr      = rst_n && xd_wr_en && !dec_abort;
        dec_stage_wr_ctx  = int'(dec_ctx);
        dec_stage_wr_addr = xd_wr_addr;
        dec_stage_wr_data = xd_wr_data;
    end

    // Draw a code, never the negative zero that no coder makes
    function automatic logic [CODE_W-1:0] random_code();
        logic [CODE_W-1:0] code;
        code = CODE_W'(rand32());
        if (code[IDX_W-1:0] == '0) begin
            code[`SRG_XCODE_SIGN] = 1'b0;
        end
        return code;
    endfunction

    function automatic logic [WORD_LLRS*CODE_W-1:0] random_word();
        logic [WORD_LLRS*CODE_W-1:0] word;
        for (int r = 0; r < WORD_LLRS; r++) begin
            word[r*CODE_W+:CODE_W] = random_code();
        end
        return word;
    endfunction

    function automatic logic [LANES*CODE_W-1:0] random_lanes();
        logic [LANES*CODE_W-1:0] word;
        for (int p = 0; p < LANES; p++) begin
            word[p*CODE_W+:CODE_W] = random_code();
        end
        return word;
    endfunction

    // Shuffle 0 .. count-1
    function automatic void shuffle(ref int order[], input int count);
        int other;
        int held;
        order = new[count];
        for (int i = 0; i < count; i++) begin
            order[i] = i;
        end
        for (int i = count - 1; i > 0; i--) begin
            other        = rand_below(i + 1);
            held         = order[i];
            order[i]     = order[other];
            order[other] = held;
        end
    endfunction

    // Bind the frames to the contexts and forget their contents
    task automatic load_frames(int eq_side, int zdiv0, int nb0, int ilv0, int zdiv1, int nb1,
                               int ilv1);
        ctx_zdiv[0] = zdiv0;
        ctx_nb[0]   = nb0;
        ctx_ilv[0]  = ilv0;
        ctx_zdiv[1] = zdiv1;
        ctx_nb[1]   = nb1;
        ctx_ilv[1]  = ilv1;
        for (int c = 0; c < 2; c++) begin
            for (int i = 0; i < NMAX; i++) begin
                model[c][i] = -1;
            end
        end
        side_eq_ctx  = eq_side;
        side_dec_ctx = 1 - eq_side;
        @(posedge clk);
        eq_ctx  <= side_eq_ctx[0];
        dec_ctx <= side_dec_ctx[0];
        eq_hdr  <= hdr_word(ctx_zdiv[side_eq_ctx], ctx_nb[side_eq_ctx], ctx_ilv[side_eq_ctx]);
        dec_hdr <= hdr_word(ctx_zdiv[side_dec_ctx], ctx_nb[side_dec_ctx], ctx_ilv[side_dec_ctx]);
    endtask

    // Both sides run a whole pass over their frames, one access a cycle with gaps
    task automatic sweep(bit eq_write, bit dec_write);
        int eq_order  [];
        int dec_order [];
        int eq_next;
        int dec_next;
        int eq_count;
        int dec_count;

        eq_count  = frame_n(side_eq_ctx) / WORD_LLRS;
        dec_count = frame_n(side_dec_ctx) / LANES;
        shuffle(eq_order, eq_count);
        shuffle(dec_order, dec_count);
        eq_next  = 0;
        dec_next = 0;
        phase    = (eq_write || dec_write) ? "write sweep" : "read sweep";
        while (eq_next < eq_count || dec_next < dec_count) begin
            @(posedge clk);
            xe_rd_en <= 1'b0;
            xe_wr_en <= 1'b0;
            xd_rd_en <= 1'b0;
            xd_wr_en <= 1'b0;
            if (eq_next < eq_count && rand_below(8) != 0) begin
                if (eq_write) begin
                    xe_wr_en   <= 1'b1;
                    xe_wr_addr <= ADDR_W'(eq_order[eq_next]);
                    xe_wr_data <= random_word();
                end else begin
                    xe_rd_en   <= 1'b1;
                    xe_rd_addr <= ADDR_W'(eq_order[eq_next]);
                end
                eq_next++;
            end
            if (dec_next < dec_count && rand_below(8) != 0) begin
                if (dec_write) begin
                    xd_wr_en   <= 1'b1;
                    xd_wr_addr <= DM_ADDR_W'(dec_order[dec_next]);
                    xd_wr_data <= random_lanes();
                end else begin
                    xd_rd_en   <= 1'b1;
                    xd_rd_addr <= DM_ADDR_W'(dec_order[dec_next]);
                end
                dec_next++;
            end
        end
        @(posedge clk);
        xe_rd_en <= 1'b0;
        xe_wr_en <= 1'b0;
        xd_rd_en <= 1'b0;
        xd_wr_en <= 1'b0;
    endtask

    // Random reads and writes on both sides, often to the same word in one cycle
    task automatic mixed(int cycles);
        int eq_count;
        int dec_count;
        int eq_addr;
        int dec_addr;

        eq_count  = frame_n(side_eq_ctx) / WORD_LLRS;
        dec_count = frame_n(side_dec_ctx) / LANES;
        phase     = "mixed";
        for (int i = 0; i < cycles; i++) begin
            @(posedge clk);
            eq_addr  = rand_below(eq_count);
            dec_addr = rand_below(dec_count);
            xe_rd_en   <= rand_below(2) != 0;
            xe_rd_addr <= ADDR_W'(eq_addr);
            xe_wr_en   <= rand_below(2) != 0;
            xe_wr_addr <= ADDR_W'(rand_below(4) == 0 ? rand_below(eq_count) : eq_addr);
            xe_wr_data <= random_word();
            xd_rd_en   <= rand_below(2) != 0;
            xd_rd_addr <= DM_ADDR_W'(dec_addr);
            xd_wr_en   <= rand_below(2) != 0;
            xd_wr_addr <= DM_ADDR_W'(rand_below(4) == 0 ? rand_below(dec_count) : dec_addr);
            xd_wr_data <= random_lanes();
            dec_abort  <= rand_below(16) == 0;
        end
        @(posedge clk);
        xe_rd_en  <= 1'b0;
        xe_wr_en  <= 1'b0;
        xd_rd_en  <= 1'b0;
        xd_wr_en  <= 1'b0;
        dec_abort <= 1'b0;
    endtask

    // Hand each context to the other side, as the loop does between passes
    task automatic swap_sides();
        side_eq_ctx  = 1 - side_eq_ctx;
        side_dec_ctx = 1 - side_dec_ctx;
        @(posedge clk);
        eq_ctx  <= side_eq_ctx[0];
        dec_ctx <= side_dec_ctx[0];
        eq_hdr  <= hdr_word(ctx_zdiv[side_eq_ctx], ctx_nb[side_eq_ctx], ctx_ilv[side_eq_ctx]);
        dec_hdr <= hdr_word(ctx_zdiv[side_dec_ctx], ctx_nb[side_dec_ctx], ctx_ilv[side_dec_ctx]);
    endtask

    // One pair of frames through every direction and both contexts
    task automatic run_pair(int zdiv0, int nb0, int ilv0, int zdiv1, int nb1, int ilv1);
        int mixed_cycles;
        for (int side = 0; side < 2; side++) begin
            load_frames(side, zdiv0, nb0, ilv0, zdiv1, nb1, ilv1);
            sweep(1'b1, 1'b1);
            swap_sides();
            sweep(1'b0, 1'b0);
            mixed_cycles = frame_n(side_eq_ctx) / WORD_LLRS + 16;
            mixed(mixed_cycles);
            swap_sides();
            sweep(1'b0, 1'b0);
        end
    endtask

    // Frame shapes: every m and Z, the largest and smallest NB that m divides
    int shape_zdiv[$];
    int shape_nb  [$];
    int shape_ilv [$];

    task automatic add_shape(int zdiv, int nb, int ilv);
        if (nb >= 2 && nb <= 64 && nb * zdiv * 32 <= NMAX && (nb % (1 << ilv)) == 0) begin
            shape_zdiv.push_back(zdiv);
            shape_nb.push_back(nb);
            shape_ilv.push_back(ilv);
        end
    endtask

    initial begin
        int seed;
        int nb_max;
        int pairs;
        int other;

        seed = 1;
        void'($value$plusargs("seed=%d", seed));
        rng_state = 32'h9e37_79b9 ^ seed;
        if (rng_state == 0) begin
            rng_state = 1;
        end
        for (int i = 0; i < 2; i++) begin
            eq_pipe_valid[i] = 1'b0;
        end
        dec_pipe_valid = 1'b0;
        for (int ilv = 0; ilv < 3; ilv++) begin
            for (int zdiv = 1; zdiv <= 8; zdiv++) begin
                nb_max = NMAX / (32 * zdiv);
                if (nb_max > 64) begin
                    nb_max = 64;
                end
                nb_max = nb_max - nb_max % (1 << ilv);
                if ($test$plusargs("all_shapes")) begin
                    for (int nb = 1 << ilv; nb <= nb_max; nb += 1 << ilv) begin
                        add_shape(zdiv, nb, ilv);
                    end
                end else begin
                    add_shape(zdiv, nb_max, ilv);
                    add_shape(zdiv, (1 << ilv) < 2 ? 2 : (1 << ilv), ilv);
                    add_shape(zdiv, 3 * (1 << ilv), ilv);
                end
            end
        end
        $display("tb_ileave: %0d lanes, N up to %0d, %0d frame shapes, seed %0d", LANES, NMAX,
                 shape_zdiv.size(), seed);

        repeat (4) @(posedge clk);
        rst_n <= 1'b1;
        repeat (2) @(posedge clk);

        pairs = shape_zdiv.size();
        for (int i = 0; i < pairs; i++) begin
            other = (i * 7 + 5) % pairs;
            run_pair(shape_zdiv[i], shape_nb[i], shape_ilv[i], shape_zdiv[other], shape_nb[other],
                     shape_ilv[other]);
            $display(
                "tb_ileave: shape %0d of %0d (m %0d, Z %0d, NB %0d) with (m %0d, Z %0d, NB %0d), %0d checks, %0d errors",
                i + 1, pairs, 1 << shape_ilv[i], 32 * shape_zdiv[i], shape_nb[i],
                1 << shape_ilv[other], 32 * shape_zdiv[other], shape_nb[other], checks, errors);
        end
        repeat (4) @(posedge clk);

        if (checks == 0) begin
            $error("tb_ileave: no read was checked");
        end
        if (collisions == 0) begin
            $error("tb_ileave: no read met a write of the same word");
        end
        if (dec_after_write == 0) begin
            $error("tb_ileave: no decoder read followed a write of the same word");
        end
        if (dropped == 0) begin
            $error("tb_ileave: no abort dropped a decoder write");
        end
        $display(
            "tb_ileave: %0d reads met a write of the same word, %0d decoder reads followed one",
            collisions, dec_after_write);
        $display("tb_ileave: %0d decoder writes dropped by an abort", dropped);
        if (errors != 0 || srg_chk_pkg::failures != 0) begin
            $error("tb_ileave: FAIL, %0d errors in %0d checks, %0d assertion failures", errors,
                   checks, srg_chk_pkg::failures);
        end else begin
            $display("tb_ileave: PASS, %0d checks", checks);
        end
        $finish;
    end

endmodule
