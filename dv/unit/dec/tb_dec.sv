// Decoder unit testbench

`include "srg_defs.vh"

// Integer loop variables drive narrow ports throughout
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */

module tb_dec;

    import "DPI-C" function void dec_dpi_seed(input int seed);
    import "DPI-C" function int dec_dpi_random(input int limit);
    import "DPI-C" function int dec_dpi_code_file(input int ctx, input string path);
    import "DPI-C" function int dec_dpi_code_random(input int ctx, input int zdiv, input int nb, input int mb,
                                                    input int extra, input int nmax);
    import "DPI-C" function int dec_dpi_code_ent(input int ctx, input int index);
    import "DPI-C" function int dec_dpi_n(input int ctx);
    import "DPI-C" function int dec_dpi_k(input int ctx);
    import "DPI-C" function int dec_dpi_frame_new(input int ctx);
    import "DPI-C" function void dec_dpi_lambda(input int ctx, input int kind, input int mu8, input int sigma8);
    import "DPI-C" function int dec_dpi_tx_code(input int ctx, input int j);
    import "DPI-C" function int dec_dpi_pass(input int ctx, input int first_pass, input int iters);
    import "DPI-C" function int dec_dpi_stop_iter(input int ctx);
    import "DPI-C" function int dec_dpi_unsat(input int ctx);
    import "DPI-C" function int dec_dpi_ext_code(input int ctx, input int j);
    import "DPI-C" function int dec_dpi_decision(input int ctx, input int i);

    localparam LANES      = `SRG_LANES;
    localparam CODE_W     = `SRG_XCODE_W;
    localparam XC_LLRS    = `SRG_XC_LLRS;
    localparam NMAX       = `SRG_NMAX;
    localparam PASS_LIMIT = 200000;

    // Kinds of channel LLRs, as dec_dpi_lambda takes them
    localparam LLR_RANDOM   = 0;
    localparam LLR_NOISY    = 1;
    localparam LLR_CODEWORD = 2;

    // Outcome classes of a pass
    localparam CLASS_ITER1  = 0;
    localparam CLASS_MIDDLE = 1;
    localparam CLASS_CLOSE  = 2;
    localparam CLASS_PREV   = 3;
    localparam CLASS_NONE   = 4;
    localparam CLASS_LAST   = 5;
    localparam CLASSES      = 6;

    logic                          clk;
    logic                          rst_n;
    logic                          dec_start;
    logic                          dec_ctx;
    logic                          dec_first_pass;
    logic                          dec_final_pass;
    logic [2:0]                    dec_iters;
    logic                          dec_abort;
    wire                           dec_done;
    wire                           dec_busy;
    wire                           dec_stop;
    wire                           dec_stop_prev;
    wire  [2:0]                    dec_stop_iter;
    wire  [`SRG_UNSAT_W-1:0]       dec_unsat;
    logic [`SRG_HDR_W-1:0]         dec_hdr;
    wire                           snap_rd_en;
    wire  [`SRG_ENT_ADDR_W-1:0]    snap_rd_addr;
    logic [`SRG_ENT_W-1:0]         snap_rd_data;
    logic                          eq_ctx;
    logic [`SRG_HDR_W-1:0]         eq_hdr;
    logic                          xe_rd_en;
    logic [`SRG_XC_ADDR_W-1:0]     xe_rd_addr;
    wire  [`SRG_XC_DATA_W-1:0]     xe_rd_data;
    logic                          xe_wr_en;
    logic [`SRG_XC_ADDR_W-1:0]     xe_wr_addr;
    logic [`SRG_XC_DATA_W-1:0]     xe_wr_data;
    logic                          eg_dm_rd_en;
    logic                          eg_dm_rd_ctx;
    logic [`SRG_DM_ADDR_W-1:0]     eg_dm_rd_addr;
    wire  [LANES-1:0]              eg_dm_rd_data;

    // Code profile of each context, played on the snapshot port
    logic [`SRG_HDR_W-1:0]         hdr_mem [0:1];
    logic [`SRG_ENT_W-1:0]         ent_mem [0:1][0:`SRG_NENT_MAX-1];

    // Frame state of each context
    bit                            fr_active [0:1];
    int                            fr_pass [0:1];
    int                            fr_outer [0:1];
    int                            fr_inner [0:1];
    int                            fr_kind [0:1];
    int                            fr_later_kind [0:1];
    int                            fr_mu [0:1];
    int                            fr_sigma [0:1];
    bit                            fr_prev_pending [0:1];
    bit                            fr_prepared [0:1];
    int                            fr_model_stop [0:1];
    int                            fr_model_iter [0:1];

    // Results
    int                            errors;
    int                            passes;
    int                            frames;
    int                            class_count [0:CLASSES-1];
    longint                        cycle;
    int                            stall_cycles;
    int                            last_pass_cycles;
    int                            last_pass_stalls;
    string                         test_name;
    int                            seed;

    srg_dec u_dut (
        .clk           (clk),
        .rst_n         (rst_n),
        .dec_start     (dec_start),
        .dec_ctx       (dec_ctx),
        .dec_first_pass(dec_first_pass),
        .dec_final_pass(dec_final_pass),
        .dec_iters     (dec_iters),
        .dec_abort     (dec_abort),
        .dec_done      (dec_done),
        .dec_busy      (dec_busy),
        .dec_stop      (dec_stop),
        .dec_stop_prev (dec_stop_prev),
        .dec_stop_iter (dec_stop_iter),
        .dec_unsat     (dec_unsat),
        .dec_hdr       (dec_hdr),
        .snap_rd_en    (snap_rd_en),
        .snap_rd_addr  (snap_rd_addr),
        .snap_rd_data  (snap_rd_data),
        .eq_ctx        (eq_ctx),
        .eq_hdr        (eq_hdr),
        .xe_rd_en      (xe_rd_en),
        .xe_rd_addr    (xe_rd_addr),
        .xe_rd_data    (xe_rd_data),
        .xe_wr_en      (xe_wr_en),
        .xe_wr_addr    (xe_wr_addr),
        .xe_wr_data    (xe_wr_data),
        .eg_dm_rd_en   (eg_dm_rd_en),
        .eg_dm_rd_ctx  (eg_dm_rd_ctx),
        .eg_dm_rd_addr (eg_dm_rd_addr),
        .eg_dm_rd_data (eg_dm_rd_data)
    );

    // Clock, cycle count and stall count
    initial begin
        clk = 1'b0;
        forever #1 clk = ~clk;
    end

    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (u_dut.u_sched.state_reg == 3'd3 && !u_dut.u_sched.halt_reg &&
            u_dut.u_sched.fifo_count_reg != 0 && !u_dut.u_sched.issue) begin
            stall_cycles <= stall_cycles + 1;
        end
    end

    // Snapshot entry port, one cycle of latency
    always @(posedge clk) begin
        if (snap_rd_en) begin
            snap_rd_data <= ent_mem[dec_ctx][snap_rd_addr];
        end
    end

    // Select the headers element by element, because Verilator does not
    // wake a continuous assign indexed into an array that a task writes.
    assign dec_hdr = dec_ctx ? hdr_mem[1] : hdr_mem[0];
    assign eq_hdr  = eq_ctx ? hdr_mem[1] : hdr_mem[0];

    // Load a code into a context
    task automatic set_code(input int ctx, input int hdr);
        hdr_mem[ctx] = hdr;
        for (int e = 0; e < `SRG_NENT_MAX; e++) begin
            ent_mem[ctx][e] = dec_dpi_code_ent(ctx, e);
        end
    endtask

    // Write the channel codes of a context through the equalizer port
    task automatic write_llrs(input int ctx);
        int words;

        words = dec_dpi_n(ctx) / XC_LLRS;
        @(negedge clk);
        eq_ctx = ctx;
        for (int a = 0; a < words; a++) begin
            xe_wr_en   = 1'b1;
            xe_wr_addr = a;
            for (int r = 0; r < XC_LLRS; r++) begin
                xe_wr_data[r*CODE_W+:CODE_W] = dec_dpi_tx_code(ctx, a * XC_LLRS + r);
            end
            @(negedge clk);
        end
        xe_wr_en = 1'b0;
    endtask

    // Read the extrinsic codes back and compare them with the model
    task automatic check_ext(input int ctx);
        int words;
        int bad;
        logic [`SRG_XC_DATA_W-1:0] data;

        words = dec_dpi_n(ctx) / XC_LLRS;
        bad = 0;
        @(negedge clk);
        eq_ctx = ctx;
        for (int a = 0; a < words + 2; a++) begin
            xe_rd_en   = a < words;
            xe_rd_addr = a;
            if (a >= 2) begin
                data = xe_rd_data;
                for (int r = 0; r < XC_LLRS; r++) begin
                    logic [CODE_W-1:0] got;
                    int                want;

                    got  = data[r*CODE_W+:CODE_W];
                    want = dec_dpi_ext_code(ctx, (a - 2) * XC_LLRS + r);
                    if (got !== CODE_W'(want)) begin
                        if (bad < 5) begin
                            $display("  extrinsic code mismatch ctx %0d position %0d: got %0d want %0d",
                                     ctx, (a - 2) * XC_LLRS + r, got, want);
                        end
                        bad++;
                    end
                end
            end
            @(negedge clk);
        end
        xe_rd_en = 1'b0;
        if (bad != 0) begin
            $display("  %0d extrinsic codes differ", bad);
            errors++;
        end
    endtask

    // Read the decisions back through the egress port, bits below limit only
    task automatic check_decisions(input int ctx, input int limit);
        int z;
        int k;
        int words;
        int bad;
        logic [LANES-1:0] data;

        z = (hdr_mem[ctx][`SRG_HDR_ZDIV]) * 32;
        k = z / LANES;
        words = dec_dpi_n(ctx) / LANES;
        bad = 0;
        @(negedge clk);
        for (int a = 0; a < words + 2; a++) begin
            eg_dm_rd_en   = a < words;
            eg_dm_rd_ctx  = ctx;
            eg_dm_rd_addr = a;
            if (a >= 2) begin
                data = eg_dm_rd_data;
                for (int p = 0; p < LANES; p++) begin
                    int b;
                    int q;
                    int bit_index;

                    b = (a - 2) / k;
                    q = (a - 2) % k;
                    bit_index = b * z + q + k * p;
                    if (bit_index < limit && data[p] !== dec_dpi_decision(ctx, bit_index)) begin
                        if (bad < 5) begin
                            $display("  decision mismatch ctx %0d bit %0d: got %b want %0d",
                                     ctx, bit_index, data[p], dec_dpi_decision(ctx, bit_index));
                        end
                        bad++;
                    end
                end
            end
            @(negedge clk);
        end
        eg_dm_rd_en = 1'b0;
        if (bad != 0) begin
            $display("  %0d decisions differ", bad);
            errors++;
        end
    endtask

    // Run one decoder pass and wait for its end
    task automatic run_pass(input int ctx, input int first, input int final_pass, input int iters);
        longint start_cycle;
        int start_stalls;

        @(negedge clk);
        dec_ctx        = ctx;
        dec_first_pass = first;
        dec_final_pass = final_pass;
        dec_iters      = iters - 1;
        dec_start      = 1'b1;
        start_cycle    = cycle;
        start_stalls   = stall_cycles;
        @(negedge clk);
        dec_start = 1'b0;
        while (!dec_done) begin
            if (cycle - start_cycle > PASS_LIMIT) begin
                $error("pass watchdog: no dec_done after %0d cycles", PASS_LIMIT);
                $finish;
            end
            @(negedge clk);
        end
        last_pass_cycles = cycle - start_cycle;
        last_pass_stalls = stall_cycles - start_stalls;
        passes++;
    endtask

    // Start a pass and abort it after a delay; no dec_done may follow
    task automatic abort_pass(input int ctx, input int first, input int iters, input int delay);
        @(negedge clk);
        dec_ctx        = ctx;
        dec_first_pass = first;
        dec_final_pass = 1'b0;
        dec_iters      = iters - 1;
        dec_start      = 1'b1;
        @(negedge clk);
        dec_start = 1'b0;
        for (int c = 0; c < delay && !dec_done; c++) begin
            @(negedge clk);
        end
        if (dec_done) begin
            $display("  pass ended before the abort after %0d cycles", delay);
            return;
        end
        dec_abort = 1'b1;
        @(negedge clk);
        dec_abort = 1'b0;
        for (int c = 0; c < 20; c++) begin
            if (dec_done || dec_busy) begin
                $display("  ctx %0d: done %b busy %b %0d cycles after the abort", ctx, dec_done, dec_busy, c);
                errors++;
            end
            @(negedge clk);
        end
        $display("ctx %0d: pass aborted after %0d cycles", ctx, delay);
    endtask

    // Start a frame in a context
    task automatic frame_begin(input int ctx, input int outer, input int inner, input int kind,
                               input int later_kind, input int mu, input int sigma);
        if (dec_dpi_frame_new(ctx) != 0) begin
            $error("model refused the code of context %0d", ctx);
            $finish;
        end
        fr_active[ctx]       = 1;
        fr_pass[ctx]         = 1;
        fr_outer[ctx]        = outer;
        fr_inner[ctx]        = inner;
        fr_kind[ctx]         = kind;
        fr_later_kind[ctx]   = later_kind;
        fr_mu[ctx]           = mu;
        fr_sigma[ctx]        = sigma;
        fr_prev_pending[ctx] = 0;
        fr_prepared[ctx]     = 0;
        frames++;
    endtask

    // Make the channel LLRs of the next pass, write them and run the model
    task automatic frame_prepare(input int ctx);
        int first;

        first = fr_pass[ctx] == 1;
        dec_dpi_lambda(ctx, first ? fr_kind[ctx] : fr_later_kind[ctx], fr_mu[ctx], fr_sigma[ctx]);
        write_llrs(ctx);
        if (!fr_prev_pending[ctx]) begin
            fr_model_stop[ctx] = dec_dpi_pass(ctx, first, fr_inner[ctx]);
            fr_model_iter[ctx] = dec_dpi_stop_iter(ctx);
        end
        fr_prepared[ctx] = 1;
    endtask

    // Run the prepared pass of a context
    task automatic frame_run(input int ctx);
        run_pass(ctx, fr_pass[ctx] == 1, fr_pass[ctx] == fr_outer[ctx], fr_inner[ctx]);
    endtask

    // Run the next pass of the frame in a context and compare the results
    task automatic frame_pass(input int ctx);
        frame_prepare(ctx);
        frame_run(ctx);
        frame_check(ctx);
    endtask

    // Compare the results of the pass just run with the model
    task automatic frame_check(input int ctx);
        int p;
        int final_pass;
        int iters;
        int model_stop;
        int model_iter;
        int n;
        int k;
        int cls;
        string what;

        p          = fr_pass[ctx];
        final_pass = p == fr_outer[ctx];
        iters      = fr_inner[ctx];
        n          = dec_dpi_n(ctx);
        k          = dec_dpi_k(ctx);
        model_stop = fr_model_stop[ctx];
        model_iter = fr_model_iter[ctx];
        fr_prepared[ctx] = 0;

        if (fr_prev_pending[ctx]) begin
            cls  = CLASS_PREV;
            what = "stop found in the next pass";
            if (!(dec_stop && dec_stop_prev && dec_stop_iter == iters)) begin
                $display("  ctx %0d pass %0d: want stop_prev at %0d, got stop %b prev %b iter %0d",
                         ctx, p, iters, dec_stop, dec_stop_prev, dec_stop_iter);
                errors++;
            end
            check_decisions(ctx, n);
            fr_active[ctx] = 0;
        end else if (model_stop && (model_iter < iters || final_pass)) begin
            cls  = (model_iter == iters) ? CLASS_CLOSE : (model_iter == 1) ? CLASS_ITER1 : CLASS_MIDDLE;
            what = "stop";
            if (!(dec_stop && !dec_stop_prev && dec_stop_iter == model_iter)) begin
                $display("  ctx %0d pass %0d: want stop at %0d, got stop %b prev %b iter %0d",
                         ctx, p, model_iter, dec_stop, dec_stop_prev, dec_stop_iter);
                errors++;
            end
            check_decisions(ctx, (model_iter < iters) ? k : n);
            fr_active[ctx] = 0;
        end else if (model_stop) begin
            cls  = CLASS_LAST;
            what = "stop at the last iteration, left to the next pass";
            if (dec_stop) begin
                $display("  ctx %0d pass %0d: want no stop yet, got stop %b prev %b iter %0d",
                         ctx, p, dec_stop, dec_stop_prev, dec_stop_iter);
                errors++;
            end
            check_decisions(ctx, n);
            fr_prev_pending[ctx] = 1;
        end else begin
            cls  = CLASS_NONE;
            what = "no stop";
            if (dec_stop) begin
                $display("  ctx %0d pass %0d: want no stop, got stop %b prev %b iter %0d",
                         ctx, p, dec_stop, dec_stop_prev, dec_stop_iter);
                errors++;
            end
            if (final_pass && dec_unsat != dec_dpi_unsat(ctx)) begin
                $display("  ctx %0d pass %0d: unsat %0d, want %0d", ctx, p, dec_unsat, dec_dpi_unsat(ctx));
                errors++;
            end
            check_ext(ctx);
            check_decisions(ctx, n);
            if (final_pass) begin
                fr_active[ctx] = 0;
            end
        end
        class_count[cls]++;
        $display("ctx %0d N %0d pass %0d of %0d, %0d iterations: %s (%0d cycles, %0d stalls, errors %0d)",
                 ctx, n, p, fr_outer[ctx], iters, what, last_pass_cycles, last_pass_stalls, errors);
        fr_pass[ctx]++;
    endtask

    // Run a frame to its end in one context
    task automatic run_frame(input int ctx, input int outer, input int inner, input int kind,
                             input int later_kind, input int mu, input int sigma);
        frame_begin(ctx, outer, inner, kind, later_kind, mu, sigma);
        while (fr_active[ctx]) begin
            frame_pass(ctx);
        end
    endtask

    // Random code of a given lifting size that fits the build
    task automatic random_code(input int ctx, input int zdiv);
        int nb_max;
        int nb;
        int mb;
        int hdr;

        nb_max = NMAX / (zdiv * 32);
        if (nb_max > 12) begin
            nb_max = 12;
        end
        nb  = 2 + dec_dpi_random(nb_max - 1);
        mb  = 1 + dec_dpi_random(nb - 1);
        if (mb > 6) begin
            mb = 6;
        end
        hdr = dec_dpi_code_random(ctx, zdiv, nb, mb, nb / 2 + dec_dpi_random(nb), NMAX);
        if (hdr == -1) begin
            $error("random code generation failed");
            $finish;
        end
        set_code(ctx, hdr);
    endtask

    task automatic file_code(input int ctx, input string path);
        int hdr;

        hdr = dec_dpi_code_file(ctx, path);
        if (hdr == -1) begin
            $error("cannot load code %s", path);
            $finish;
        end
        set_code(ctx, hdr);
    endtask

    // Noise settings that give a mix of outcomes
    task automatic random_frame(input int ctx, input int outer, input int inner);
        int mu;
        int sigma;

        mu    = 24 + dec_dpi_random(48);
        sigma = 12 + dec_dpi_random(32);
        run_frame(ctx, outer, inner, LLR_NOISY, dec_dpi_random(3) == 0 ? LLR_RANDOM : LLR_NOISY, mu, sigma);
    endtask

    // Start a frame with the noise settings of random_frame
    task automatic random_frame_begin(input int ctx);
        frame_begin(ctx, 1 + dec_dpi_random(4), 1 + dec_dpi_random(4), LLR_NOISY,
                    dec_dpi_random(3) == 0 ? LLR_RANDOM : LLR_NOISY, 24 + dec_dpi_random(48), 12 + dec_dpi_random(32));
    endtask

    // Tests
    task automatic test_smoke();
        random_code(0, 1);
        run_frame(0, 2, 2, LLR_NOISY, LLR_NOISY, 24, 32);
        random_code(0, 2);
        run_frame(0, 3, 1, LLR_RANDOM, LLR_RANDOM, 0, 0);
    endtask

    task automatic test_zsweep();
        for (int zdiv = 1; zdiv <= `SRG_ZDIV_MAX; zdiv++) begin
            if (zdiv * 32 * 2 <= NMAX) begin
                for (int inner = 1; inner <= 4; inner++) begin
                    random_code(0, zdiv);
                    random_frame(0, 1 + dec_dpi_random(4), inner);
                    random_code(1, zdiv);
                    run_frame(1, 2, inner, LLR_RANDOM, LLR_RANDOM, 0, 0);
                end
            end
        end
    endtask

    task automatic test_stops();
        for (int f = 0; f < 300; f++) begin
            random_code(0, 1 + dec_dpi_random(`SRG_ZDIV_MAX < 4 ? `SRG_ZDIV_MAX : 4));
            random_frame(0, 1 + dec_dpi_random(4), 1 + dec_dpi_random(4));
        end
    endtask

    task automatic test_codeword();
        for (int inner = 1; inner <= 4; inner++) begin
            for (int outer = 1; outer <= 3; outer++) begin
                random_code(0, 1 + dec_dpi_random(`SRG_ZDIV_MAX));
                run_frame(0, outer, inner, LLR_CODEWORD, LLR_RANDOM, 0, 0);
            end
        end
    endtask

    // The older frame iterates in context 0 while younger ones converge in context 1
    task automatic test_alternate();
        for (int round = 0; round < 3; round++) begin
            random_code(0, 1 + dec_dpi_random(`SRG_ZDIV_MAX));
            random_code(1, 1 + dec_dpi_random(`SRG_ZDIV_MAX));
            frame_begin(0, 4, 2, LLR_RANDOM, LLR_RANDOM, 0, 0);
            frame_pass(0);
            frame_begin(1, 3, 1 + dec_dpi_random(4), LLR_NOISY, LLR_NOISY, 40, 16);
            while (fr_active[0] || fr_active[1]) begin
                if (fr_active[1]) begin
                    frame_pass(1);
                end else begin
                    frame_begin(1, 2, 1 + dec_dpi_random(4), LLR_CODEWORD, LLR_RANDOM, 0, 0);
                    frame_pass(1);
                end
                if (fr_active[0]) begin
                    frame_pass(0);
                end
            end
        end
    endtask

    // Write the next pass of one context while the other decodes
    task automatic test_overlap();
        int ctx;
        int started;

        random_code(0, 1 + dec_dpi_random(`SRG_ZDIV_MAX));
        random_code(1, 1 + dec_dpi_random(`SRG_ZDIV_MAX));
        frame_begin(0, 4, 1 + dec_dpi_random(4), LLR_RANDOM, LLR_RANDOM, 0, 0);
        frame_begin(1, 3, 1 + dec_dpi_random(4), LLR_NOISY, LLR_NOISY, 32, 24);
        started = 2;
        ctx = 0;
        while (fr_active[0] || fr_active[1]) begin
            if (fr_active[ctx]) begin
                if (!fr_prepared[ctx]) begin
                    frame_prepare(ctx);
                end
                fork
                    frame_run(ctx);
                    begin
                        if (fr_active[1-ctx] && !fr_prepared[1-ctx]) begin
                            frame_prepare(1 - ctx);
                        end
                    end
                join
                frame_check(ctx);
                if (!fr_active[ctx] && started < 10) begin
                    random_code(ctx, 1 + dec_dpi_random(`SRG_ZDIV_MAX));
                    random_frame_begin(ctx);
                    started++;
                end
            end
            ctx = 1 - ctx;
        end
    endtask

    task automatic test_reuse();
        for (int f = 0; f < 16; f++) begin
            int ctx;

            ctx = f % 2;
            random_code(ctx, 1 + dec_dpi_random(`SRG_ZDIV_MAX));
            random_frame(ctx, 1 + dec_dpi_random(3), 1 + dec_dpi_random(4));
        end
    endtask

    // Abort passes part way; the next frames in both contexts must still match
    task automatic test_abort();
        for (int f = 0; f < 12; f++) begin
            int ctx;

            ctx = f % 2;
            random_code(ctx, 1 + dec_dpi_random(`SRG_ZDIV_MAX));
            if (f % 3 == 0) begin
                abort_pass(ctx, 1, 1 + dec_dpi_random(4), 1 + dec_dpi_random(300));
            end else begin
                frame_begin(ctx, 3, 1 + dec_dpi_random(4), LLR_NOISY, LLR_NOISY, 24, 40);
                frame_pass(ctx);
                abort_pass(ctx, 0, fr_inner[ctx], 1 + dec_dpi_random(300));
            end
            random_frame(ctx, 1 + dec_dpi_random(3), 1 + dec_dpi_random(4));
        end
    endtask

    // Run frames of one code file
    task automatic test_code(input string path);
        file_code(0, path);
        file_code(1, path);
        for (int f = 0; f < 6; f++) begin
            random_frame(f % 2, 1 + dec_dpi_random(3), 1 + dec_dpi_random(4));
        end
        run_frame(0, 2, 2, LLR_CODEWORD, LLR_RANDOM, 0, 0);
    endtask

    // Throughput code at 4 outer by 2 inner iterations with no early stop
    task automatic test_throughput(input string path);
        int limit;
        int worst;

        file_code(0, path);
        limit = (dec_dpi_n(0) * 4) / 10;
        frame_begin(0, 4, 2, LLR_RANDOM, LLR_RANDOM, 0, 0);
        worst = 0;
        while (fr_active[0]) begin
            frame_pass(0);
            $display("throughput: pass %0d took %0d cycles with %0d stall cycles (limit %0d)",
                     fr_pass[0] - 1, last_pass_cycles, last_pass_stalls, limit);
            if (last_pass_cycles > worst) begin
                worst = last_pass_cycles;
            end
        end
        if (worst > limit) begin
            $display("  a pass took %0d cycles, above the specification's limit of %0d", worst, limit);
            errors++;
        end
    endtask

    initial begin
        string path;

        if (!$value$plusargs("seed=%d", seed)) begin
            seed = 1;
        end
        if (!$value$plusargs("test=%s", test_name)) begin
            test_name = "smoke";
        end
        dec_dpi_seed(seed);
        errors         = 0;
        passes         = 0;
        frames         = 0;
        cycle          = 0;
        stall_cycles   = 0;
        for (int c = 0; c < CLASSES; c++) begin
            class_count[c] = 0;
        end
        rst_n          = 1'b0;
        dec_start      = 1'b0;
        dec_ctx        = 1'b0;
        dec_first_pass = 1'b0;
        dec_final_pass = 1'b0;
        dec_iters      = 3'd0;
        dec_abort      = 1'b0;
        eq_ctx         = 1'b0;
        xe_rd_en       = 1'b0;
        xe_rd_addr     = '0;
        xe_wr_en       = 1'b0;
        xe_wr_addr     = '0;
        xe_wr_data     = '0;
        eg_dm_rd_en    = 1'b0;
        eg_dm_rd_ctx   = 1'b0;
        eg_dm_rd_addr  = '0;
        hdr_mem[0]     = '0;
        hdr_mem[1]     = '0;
        repeat (4) @(negedge clk);
        rst_n = 1'b1;
        repeat (2) @(negedge clk);

        $display("dec test %s, seed %0d, %0d lanes", test_name, seed, LANES);
        case (test_name)
            "smoke": test_smoke();
            "zsweep": test_zsweep();
            "stops": test_stops();
            "codeword": test_codeword();
            "alternate": test_alternate();
            "reuse": test_reuse();
            "overlap": test_overlap();
            "abort": test_abort();
            "code": begin
                if (!$value$plusargs("code=%s", path)) begin
                    $error("test code needs +code=PATH");
                end
                test_code(path);
            end
            "throughput": begin
                if (!$value$plusargs("code=%s", path)) begin
                    path = "dv/tests/cases/t10240.code";
                end
                test_throughput(path);
            end
            default: begin
                $error("unknown test %s", test_name);
            end
        endcase

        $display("outcomes: %0d stop at iteration 1, %0d middle, %0d last (final), %0d last (next pass), %0d none",
                 class_count[CLASS_ITER1], class_count[CLASS_MIDDLE], class_count[CLASS_CLOSE],
                 class_count[CLASS_LAST], class_count[CLASS_NONE]);
        if (test_name == "stops") begin
            for (int c = 0; c < CLASSES; c++) begin
                if (class_count[c] == 0) begin
                    $display("  outcome class %0d never reached", c);
                    errors++;
                end
            end
        end
        if (errors != 0 || srg_chk_pkg::failures != 0) begin
            $error("dec test %s: %0d frames, %0d passes, %0d errors, %0d assertion failures", test_name,
                   frames, passes, errors, srg_chk_pkg::failures);
        end else begin
            $display("dec test %s: %0d frames, %0d passes, all match the model", test_name, frames, passes);
        end
        $finish;
    end

endmodule
