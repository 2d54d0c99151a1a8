// Register block unit testbench

`include "srg_defs.vh"

module tb_regs;

    import "DPI-C" function void srg_dpi_build(
        input int isi_mem,
        input int nmax
    );
    import "DPI-C" function void srg_dpi_code_hdr(input int hdr);
    import "DPI-C" function void srg_dpi_code_ent(
        input int index,
        input int ent
    );
    import "DPI-C" function int srg_dpi_code_check();

    localparam int SMALL_CNT_W = 4;
    localparam int ENT_W = `SRG_ENT_W;
    localparam int NENT_MAX = `SRG_NENT_MAX;
    localparam int NMAX = `SRG_NMAX;
    localparam int VALID_CYCLES = 300;
    localparam longint WATCHDOG = 3000000;

    logic                       clk = 1'b0;
    logic                       rst_n = 1'b0;

    // APB, shared by both units, one select each
    logic                       psel_main = 1'b0;
    logic                       psel_small = 1'b0;
    logic                       penable = 1'b0;
    logic                       pwrite = 1'b0;
    logic [`SRG_APB_ADDR_W-1:0] paddr = '0;
    logic [               31:0] pwdata = '0;
    wire  [               31:0] prdata_main;
    wire                        pready_main;
    wire                        pslverr_main;
    wire  [               31:0] prdata_small;
    wire                        pready_small;
    wire                        pslverr_small;
    logic                       use_small = 1'b0;

    // Unit outputs
    wire                        irq;
    wire                        ctrl_enable;
    wire                        ctrl_flush;
    wire                        ctrl_abort;
    wire  [                3:0] code_valid;
    wire  [                3:0] isi_valid;
    wire  [   4*`SRG_HDR_W-1:0] code_hdr_flat;
    wire  [  4*`SRG_TAPS_W-1:0] isi_taps_flat;
    wire  [ 4*`SRG_EXTRA_W-1:0] isi_extra_flat;
    wire  [          ENT_W-1:0] prof_rd_data;
    wire  [4*`SRG_EST_CTRL_W-1:0] isi_est_flat;
    wire  [ `SRG_PILOT_SEQ_W-1:0] pilot_seq_cfg;

    // Estimator side
    logic                    est_valid = 1'b0;
    logic [`SRG_TAPS*16-1:0] est_taps = '0;
    logic [`SRG_EXTRA_W-1:0] est_extra = '0;
    logic                    est_sat = 1'b0;
    logic [            15:0] est_tag = '0;

    // Ingress side
    logic                       prof_rd_en = 1'b0;
    logic [                1:0] prof_rd_sel = '0;
    logic [`SRG_ENT_ADDR_W-1:0] prof_rd_addr = '0;
    logic                       copy_busy = 1'b0;
    logic [                1:0] copy_code_sel = '0;
    logic                       idle = 1'b1;
    logic [     `SRG_SLOTS-1:0] slots_busy = '0;
    logic                       ev_admit = 1'b0;
    logic                       ev_stat_valid = 1'b0;
    logic [     `SRG_RES_W-1:0] ev_stat_result = '0;
    logic                       ev_stat_converged = 1'b0;
    logic [                5:0] ev_stat_iters = '0;

    always #5 clk = ~clk;

    srg_regs u_dut (
        .clk              (clk),
        .rst_n            (rst_n),
        .s_apb_psel       (psel_main),
        .s_apb_penable    (penable),
        .s_apb_pwrite     (pwrite),
        .s_apb_paddr      (paddr),
        .s_apb_pwdata     (pwdata),
        .s_apb_prdata     (prdata_main),
        .s_apb_pready     (pready_main),
        .s_apb_pslverr    (pslverr_main),
        .irq              (irq),
        .ctrl_enable      (ctrl_enable),
        .ctrl_flush       (ctrl_flush),
        .ctrl_abort       (ctrl_abort),
        .code_valid       (code_valid),
        .isi_valid        (isi_valid),
        .code_hdr_flat    (code_hdr_flat),
        .isi_taps_flat    (isi_taps_flat),
        .isi_extra_flat   (isi_extra_flat),
        .isi_est_flat     (isi_est_flat),
        .pilot_seq_cfg    (pilot_seq_cfg),
        .prof_rd_en       (prof_rd_en),
        .prof_rd_sel      (prof_rd_sel),
        .prof_rd_addr     (prof_rd_addr),
        .prof_rd_data     (prof_rd_data),
        .copy_busy        (copy_busy),
        .copy_code_sel    (copy_code_sel),
        .idle             (idle),
        .slots_busy       (slots_busy),
        .ev_admit         (ev_admit),
        .ev_stat_valid    (ev_stat_valid),
        .ev_stat_result   (ev_stat_result),
        .ev_stat_converged(ev_stat_converged),
        .ev_stat_iters    (ev_stat_iters),
        .est_valid        (est_valid),
        .est_taps         (est_taps),
        .est_extra        (est_extra),
        .est_sat          (est_sat),
        .est_tag          (est_tag)
    );

    // Narrow counters for the saturation test
    wire                     small_irq;
    wire                     small_ctrl_enable;
    wire                     small_ctrl_flush;
    wire                     small_ctrl_abort;
    wire [              3:0] small_code_valid;
    wire [              3:0] small_isi_valid;
    wire [ 4*`SRG_HDR_W-1:0] small_code_hdr_flat;
    wire [4*`SRG_TAPS_W-1:0] small_isi_taps_flat;
    wire [4*`SRG_EXTRA_W-1:0] small_isi_extra_flat;
    wire [        ENT_W-1:0] small_prof_rd_data;
    wire [4*`SRG_EST_CTRL_W-1:0] small_isi_est_flat;
    wire [ `SRG_PILOT_SEQ_W-1:0] small_pilot_seq_cfg;

    srg_regs #(
        .CNT_W(SMALL_CNT_W)
    ) u_small (
        .clk              (clk),
        .rst_n            (rst_n),
        .s_apb_psel       (psel_small),
        .s_apb_penable    (penable),
        .s_apb_pwrite     (pwrite),
        .s_apb_paddr      (paddr),
        .s_apb_pwdata     (pwdata),
        .s_apb_prdata     (prdata_small),
        .s_apb_pready     (pready_small),
        .s_apb_pslverr    (pslverr_small),
        .irq              (small_irq),
        .ctrl_enable      (small_ctrl_enable),
        .ctrl_flush       (small_ctrl_flush),
        .ctrl_abort       (small_ctrl_abort),
        .code_valid       (small_code_valid),
        .isi_valid        (small_isi_valid),
        .code_hdr_flat    (small_code_hdr_flat),
        .isi_taps_flat    (small_isi_taps_flat),
        .isi_extra_flat   (small_isi_extra_flat),
        .isi_est_flat     (small_isi_est_flat),
        .pilot_seq_cfg    (small_pilot_seq_cfg),
        .prof_rd_en       (1'b0),
        .prof_rd_sel      (2'd0),
        .prof_rd_addr     ({`SRG_ENT_ADDR_W{1'b0}}),
        .prof_rd_data     (small_prof_rd_data),
        .copy_busy        (1'b0),
        .copy_code_sel    (2'd0),
        .idle             (idle),
        .slots_busy       (slots_busy),
        .ev_admit         (ev_admit),
        .ev_stat_valid    (ev_stat_valid),
        .ev_stat_result   (ev_stat_result),
        .ev_stat_converged(ev_stat_converged),
        .ev_stat_iters    (ev_stat_iters),
        .est_valid        (est_valid),
        .est_taps         (est_taps),
        .est_extra        (est_extra),
        .est_sat          (est_sat),
        .est_tag          (est_tag)
    );

    // Results
    int     checks = 0;
    int     errors = 0;
    longint cycle = 0;

    function automatic void check(bit ok, string what);
        checks++;
        if (!ok) begin
            errors++;
            $error("tb_regs: %s", what);
        end
    endfunction

    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (cycle > WATCHDOG) begin
            $fatal(1, "tb_regs: watchdog at cycle %0d", cycle);
        end
    end

    // Random numbers, the same in every simulator
    int unsigned rng_state;

    function automatic int unsigned rand32();
        rng_state = rng_state ^ (rng_state << 13);
        rng_state = rng_state ^ (rng_state >> 17);
        rng_state = rng_state ^ (rng_state << 5);
        return rng_state;
    endfunction

    function automatic int rand_range(int low, int high);
        return low + int'(rand32() % $unsigned(high - low + 1));
    endfunction

    // APB transfer with a count of wait states
    task automatic apb(input bit write, input logic [12:0] addr, input logic [31:0] data,
                       output logic [31:0] rdata, output bit err, output int waits);
        @(posedge clk);
        psel_main  <= !use_small;
        psel_small <= use_small;
        penable    <= 1'b0;
        pwrite     <= write;
        paddr      <= addr;
        pwdata     <= data;
        @(posedge clk);
        penable <= 1'b1;
        waits = 0;
        forever begin
            @(negedge clk);
            if (use_small ? pready_small : pready_main) begin
                rdata = use_small ? prdata_small : prdata_main;
                err   = use_small ? pslverr_small : pslverr_main;
                break;
            end
            waits++;
            if (waits > 5000) begin
                $fatal(1, "tb_regs: APB transfer to 0x%03h never completed", addr);
            end
        end
        @(posedge clk);
        psel_main  <= 1'b0;
        psel_small <= 1'b0;
        penable    <= 1'b0;

        // Return where the outputs of the completing edge are settled
        @(negedge clk);
    endtask

    task automatic write_reg(input logic [12:0] addr, input logic [31:0] data, output bit err);
        logic [31:0] rdata;
        int          waits;
        apb(1'b1, addr, data, rdata, err, waits);
    endtask

    task automatic read_reg(input logic [12:0] addr, output logic [31:0] data, output bit err);
        int waits;
        apb(1'b0, addr, 32'd0, data, err, waits);
    endtask

    task automatic expect_read(input logic [12:0] addr, input logic [31:0] value,
                               input string what);
        logic [31:0] data;
        bit          err;
        read_reg(addr, data, err);
        check(!err && data === value, $sformatf(
              "%s: read 0x%03h gave 0x%08h err %0d, expected 0x%08h", what, addr, data, err, value
              ));
    endtask

    task automatic expect_write(input logic [12:0] addr, input logic [31:0] value,
                                input bit want_err, input string what);
        bit err;
        write_reg(addr, value, err);
        check(err == want_err, $sformatf(
              "%s: write 0x%03h got PSLVERR %0d, expected %0d", what, addr, err, want_err));
    endtask

    // Copy port: the ingress copy reads one entry a cycle
    logic [ENT_W-1:0] ent_model               [4][NENT_MAX];
    logic             copy_check_valid = 1'b0;
    logic [ENT_W-1:0] copy_expect;

    always @(posedge clk) begin
        if (copy_check_valid) begin
            check(prof_rd_data === copy_expect, $sformatf(
                  "copy read gave 0x%04h, expected 0x%04h", prof_rd_data, copy_expect));
        end
        copy_check_valid <= prof_rd_en;
        copy_expect      <= ent_model[prof_rd_sel][prof_rd_addr];
    end

    task automatic copy_profile(input int prof, input int count);
        @(posedge clk);
        copy_busy     <= 1'b1;
        copy_code_sel <= prof[1:0];
        for (int e = 0; e < count; e++) begin
            prof_rd_en   <= 1'b1;
            prof_rd_sel  <= prof[1:0];
            prof_rd_addr <= e[7:0];
            @(posedge clk);
        end
        prof_rd_en <= 1'b0;
        copy_busy  <= 1'b0;
    endtask

    // Code profiles
    typedef struct {
        int          zdiv;
        int          nb;
        int          mb;
        int          ilv;
        int          scale;
        int          nent;
        logic [14:0] ent[NENT_MAX];
    } code_t;

    function automatic logic [31:0] hdr_word(code_t code);
        logic [31:0] word;
        word = '0;
        word[`SRG_HDR_ZDIV]  = code.zdiv[3:0];
        word[`SRG_HDR_NB]    = code.nb[6:0];
        word[`SRG_HDR_MB]    = code.mb[4:0];
        word[`SRG_HDR_ILV]   = code.ilv[1:0];
        word[`SRG_HDR_SCALE] = code.scale[4:0];
        word[`SRG_HDR_NENT]  = code.nent[8:0];
        return word;
    endfunction

    function automatic logic [14:0] ent_word(int col, int shift, bit last);
        logic [14:0] word;
        word = '0;
        word[`SRG_ENT_COL] = col[5:0];
        word[`SRG_ENT_SHIFT] = shift[7:0];
        word[`SRG_ENT_LAST] = last;
        return word;
    endfunction

    // A legal code: layer l holds the columns c with c mod m_b = l, plus random extras
    function automatic code_t legal_code();
        code_t code;
        int    words_max;
        int    count;
        int    size;
        bit    in_layer[64];
        int    col;
        int    extra;

        words_max = NMAX / 32;
        code.zdiv = rand_range(1, 8);
        code.ilv  = rand_range(0, 2);
        code.nb   = rand_range(1, 64 >> code.ilv) << code.ilv;
        while (code.nb * code.zdiv > words_max || code.nb < 2) begin
            code.nb = rand_range(1, 64 >> code.ilv) << code.ilv;
            if (code.nb * code.zdiv > words_max) begin
                code.zdiv = rand_range(1, 8);
            end
        end
        code.mb    = rand_range((code.nb + 31) / 32, code.nb - 1 < 16 ? code.nb - 1 : 16);
        code.scale = rand_range(1, 16);
        count = 0;
        for (int layer = 0; layer < code.mb; layer++) begin
            size = 0;
            for (int c = 0; c < 64; c++) begin
                in_layer[c] = 1'b0;
            end
            for (int c = layer; c < code.nb; c += code.mb) begin
                in_layer[c] = 1'b1;
                size++;
            end
            extra = rand_range(0, 3);
            for (int i = 0; i < extra && size < 32; i++) begin
                col = rand_range(0, code.nb - 1);
                if (!in_layer[col]) begin
                    in_layer[col] = 1'b1;
                    size++;
                end
            end
            for (int c = 0; c < 64; c++) begin
                if (in_layer[c]) begin
                    code.ent[count] = ent_word(c, rand_range(0, code.zdiv * 32 - 1), 1'b0);
                    count++;
                end
            end
            code.ent[count-1][`SRG_ENT_LAST] = 1'b1;
        end
        code.nent = count;
        for (int e = count; e < NENT_MAX; e++) begin
            code.ent[e] = '0;
        end
        return code;
    endfunction

    // Expected CHECK_ERR from the reference model
    function automatic int model_check(code_t code);
        srg_dpi_code_hdr(int'(hdr_word(code)));
        for (int e = 0; e < NENT_MAX; e++) begin
            srg_dpi_code_ent(e, int'(code.ent[e]));
        end
        return srg_dpi_code_check();
    endfunction

    // Load a code into profile p while it is invalid
    task automatic load_code(input int prof, input code_t code, input int entries);
        bit err;
        write_reg(`SRG_REG_CODE_HDR + 13'(4 * prof), hdr_word(code), err);
        check(!err, $sformatf("header write of invalid profile %0d refused", prof));
        for (int e = 0; e < entries; e++) begin
            write_reg(`SRG_REG_CODE_ENT + 13'(12'h400 * prof + 4 * e), {17'd0, code.ent[e]}, err);
            check(!err, $sformatf("entry write of invalid profile %0d refused", prof));
            ent_model[prof][e] = code.ent[e];
        end
    endtask

    // Set one code valid bit and compare the outcome with the expected mask
    task automatic validate(input int prof, input code_t code, input int expect_mask,
                            input string what);
        logic [31:0] rdata;
        logic [31:0] prior;
        bit          err;
        int          waits;
        read_reg(`SRG_REG_PROF_VALID, prior, err);
        apb(1'b1, `SRG_REG_PROF_VALID, prior | (32'd1 << prof), rdata, err, waits);
        check(err == (expect_mask != 0), $sformatf(
              "%s: PSLVERR %0d for mask 0x%04h", what, err, expect_mask));
        check(waits <= VALID_CYCLES, $sformatf("%s: validation took %0d cycles", what, waits));
        expect_read(`SRG_REG_CHECK_ERR, expect_mask, what);
        expect_read(`SRG_REG_PROF_VALID, expect_mask == 0 ? (prior | (32'd1 << prof)) : prior,
                    what);
    endtask

    task automatic invalidate(input int prof);
        logic [31:0] value;
        bit          err;
        read_reg(`SRG_REG_PROF_VALID, value, err);
        write_reg(`SRG_REG_PROF_VALID, value & ~(32'd1 << prof), err);
        check(!err, "clearing a valid bit refused");
    endtask

    // Events from ingress and egress
    int count_admitted = 0;
    int count_decoded = 0;
    int count_converged = 0;
    int count_rejected = 0;
    int count_aborted = 0;
    int count_iters = 0;

    task automatic stat_event(input int result, input bit converged, input int iters);
        @(posedge clk);
        ev_stat_valid     <= 1'b1;
        ev_stat_result    <= result[2:0];
        ev_stat_converged <= converged;
        ev_stat_iters     <= iters[5:0];
        @(posedge clk);
        ev_stat_valid     <= 1'b0;
        ev_stat_converged <= 1'b0;
        ev_stat_iters     <= '0;
        if (result == 0) begin
            count_decoded++;
            count_iters += iters;
            if (converged) begin
                count_converged++;
            end
        end else if (result <= 4) begin
            count_rejected++;
        end else begin
            count_aborted++;
        end
    endtask

    task automatic admit_event();
        @(posedge clk);
        ev_admit <= 1'b1;
        @(posedge clk);
        ev_admit <= 1'b0;
        count_admitted++;
    endtask

    // Abort pulses seen on the output
    int abort_pulses = 0;

    always @(posedge clk) begin
        if (rst_n && ctrl_abort) begin
            abort_pulses++;
        end
    end

    // Reset with a transfer held on the bus
    task automatic test_reset();
        $display("tb_regs: reset with a transfer on the bus");
        rst_n     <= 1'b0;
        psel_main <= 1'b1;
        penable   <= 1'b1;
        pwrite    <= 1'b1;
        paddr     <= `SRG_REG_CTRL;
        pwdata    <= 32'h7;
        for (int i = 0; i < 6; i++) begin
            @(negedge clk);
            if (i > 0) begin
                check(!pready_main && !pslverr_main, "unit answered APB during reset");
                check(!irq && !ctrl_enable && !ctrl_abort && !ctrl_flush,
                      "control outputs active during reset");
                check(code_valid == 4'd0 && isi_valid == 4'd0, "profile valid during reset");
            end
        end
        @(posedge clk);
        pwrite <= 1'b0;
        paddr  <= `SRG_REG_ID;
        rst_n  <= 1'b1;

        // Answer nothing in the first two cycles out of reset
        for (int i = 0; i < 2; i++) begin
            @(negedge clk);
            check(!pready_main, $sformatf("PREADY in cycle %0d out of reset", i));
        end
        @(negedge clk);
        check(pready_main && !pslverr_main && prdata_main == `SRG_ID_VALUE,
              "read held over reset not answered in the third cycle");
        @(posedge clk);
        psel_main <= 1'b0;
        penable   <= 1'b0;
        @(posedge clk);
        check(!ctrl_enable && !ctrl_flush, "write during reset landed");
    endtask

    // Reset values and access types
    task automatic test_map();
        logic [12:0] unmapped[] = '{
            13'h01c,
            13'h038,
            13'h03c,
            13'h050,
            13'h05c,
            13'h0b4,
            13'h0bc,
            13'h0d8,
            13'h0fc,
            13'h3fc,
            13'h1400,
            13'h1ffc
        };
        logic [31:0] data;
        bit err;
        int waits;

        $display("tb_regs: reset values and access types");
        idle       <= 1'b1;
        slots_busy <= 3'b000;
        expect_read(`SRG_REG_ID, `SRG_ID_VALUE, "ID");
        expect_read(`SRG_REG_CTRL, 32'd0, "CTRL reset");
        expect_read(`SRG_REG_STATUS, 32'd1, "STATUS idle");
        expect_read(`SRG_REG_IRQ_STATUS, 32'd0, "IRQ_STATUS reset");
        expect_read(`SRG_REG_IRQ_ENABLE, 32'd0, "IRQ_ENABLE reset");
        expect_read(`SRG_REG_PROF_VALID, 32'd0, "PROF_VALID reset");
        expect_read(`SRG_REG_CHECK_ERR, 32'd0, "CHECK_ERR reset");
        for (int i = 0; i < 6; i++) begin
            expect_read(`SRG_REG_CNT_ADMITTED + 13'(4 * i), 32'd0, "counter reset");
        end
        for (int q = 0; q < 4; q++) begin
            expect_read(`SRG_REG_ISI_EXTRA + 13'(8 * q), 32'd0, "ISI_EXTRA_LO reset");
            expect_read(`SRG_REG_ISI_EXTRA + 13'(8 * q + 4), 32'd0, "ISI_EXTRA_HI reset");
        end
        check(isi_extra_flat === '0, "extra taps output after reset");

        // Read-only registers refuse writes and keep their value
        expect_write(`SRG_REG_ID, 32'h0, 1'b1, "ID write");
        expect_read(`SRG_REG_ID, `SRG_ID_VALUE, "ID after write");
        expect_write(`SRG_REG_STATUS, 32'hffff_ffff, 1'b1, "STATUS write");
        expect_write(`SRG_REG_CHECK_ERR, 32'hffff_ffff, 1'b1, "CHECK_ERR write");
        expect_read(`SRG_REG_CHECK_ERR, 32'd0, "CHECK_ERR after write");

        // STATUS follows the ingress
        idle       <= 1'b0;
        slots_busy <= 3'b101;
        expect_read(`SRG_REG_STATUS, 32'h50, "STATUS busy");
        idle       <= 1'b1;
        slots_busy <= 3'b000;

        // Unmapped addresses
        foreach (unmapped[i]) begin
            read_reg(unmapped[i], data, err);
            check(err && data == 32'd0, $sformatf(
                  "unmapped read 0x%04h gave 0x%08h err %0d", unmapped[i], data, err));
            expect_write(unmapped[i], 32'hffff_ffff, 1'b1, "unmapped write");
        end
        expect_read(`SRG_REG_CTRL, 32'd0, "CTRL after unmapped writes");

        // Read-write registers and their reserved bits
        expect_write(`SRG_REG_IRQ_ENABLE, 32'hffff_fffa, 1'b0, "IRQ_ENABLE write");
        expect_read(`SRG_REG_IRQ_ENABLE, 32'h2, "IRQ_ENABLE readback");
        expect_write(`SRG_REG_IRQ_ENABLE, 32'h0, 1'b0, "IRQ_ENABLE clear");
        expect_write(`SRG_REG_CTRL, 32'hffff_fff9, 1'b0, "CTRL write");
        expect_read(`SRG_REG_CTRL, 32'h1, "CTRL readback");
        check(ctrl_enable && !ctrl_flush, "CTRL outputs");
        expect_write(`SRG_REG_CTRL, 32'h0, 1'b0, "CTRL clear");

        // Headers, taps and entries of invalid profiles are plain storage
        for (int p = 0; p < 4; p++) begin
            expect_write(`SRG_REG_CODE_HDR + 13'(4 * p), 32'h1234_5670 + p, 1'b0, "header write");
            expect_write(`SRG_REG_ISI_TAPS + 13'(8 * p), 32'h0102_0304 * (p + 1), 1'b0,
                         "taps low write");
            expect_write(`SRG_REG_ISI_TAPS + 13'(8 * p + 4), 32'h1122_3344 + p, 1'b0,
                         "taps high write");
            expect_write(`SRG_REG_CODE_ENT + 13'(12'h400 * p + 4 * 255), 32'hffff_8000 | p, 1'b0,
                         "entry write");
        end
        for (int p = 0; p < 4; p++) begin
            expect_read(`SRG_REG_CODE_HDR + 13'(4 * p), 32'h1234_5670 + p, "header readback");
            expect_read(`SRG_REG_ISI_TAPS + 13'(8 * p), 32'h0102_0304 * (p + 1),
                        "taps low readback");
            expect_read(`SRG_REG_ISI_TAPS + 13'(8 * p + 4), 32'h1122_3344 + p,
                        "taps high readback");
            expect_read(`SRG_REG_CODE_ENT + 13'(12'h400 * p + 4 * 255), 32'h0000_0000 | p,
                        "entry readback drops LAST");
            check(code_hdr_flat[32*p+:32] == 32'h1234_5670 + p, "header output");
            check(isi_taps_flat[64*p+:64] == {32'h1122_3344 + p, 32'h0102_0304 * (p + 1)},
                  "taps output");
            ent_model[p][255] = 15'(p);
        end

        // Registers answer in the first access cycle, entries one cycle later
        apb(1'b0, `SRG_REG_CTRL, 32'd0, data, err, waits);
        check(waits == 0, $sformatf("CTRL read took %0d wait states", waits));
        apb(1'b1, `SRG_REG_IRQ_ENABLE, 32'd0, data, err, waits);
        check(waits == 0, $sformatf("IRQ_ENABLE write took %0d wait states", waits));
        apb(1'b0, `SRG_REG_CODE_ENT + 13'(4 * 255), 32'd0, data, err, waits);
        check(waits == 1, $sformatf("entry read took %0d wait states", waits));
        apb(1'b1, `SRG_REG_CODE_ENT + 13'(4 * 255), 32'd0, data, err, waits);
        check(waits == 0, $sformatf("entry write took %0d wait states", waits));
        ent_model[0][255] = 15'd0;
    endtask

    // Extra taps: storage while invalid, refused while valid
    function automatic logic [31:0] extra_word(input int q, input bit high, input int round);
        return 32'h8040_2010 ^ {4{8'(17 * q + 5 * round + (high ? 3 : 0))}};
    endfunction

    task automatic test_extra();
        logic [31:0] low;
        logic [31:0] high;
        logic [63:0] kept [4];

        $display("tb_regs: extra taps");
        for (int q = 0; q < 4; q++) begin
            low  = extra_word(q, 1'b0, 0);
            high = extra_word(q, 1'b1, 0);
            expect_write(`SRG_REG_ISI_EXTRA + 13'(8 * q), low, 1'b0, "ISI_EXTRA_LO write");
            expect_write(`SRG_REG_ISI_EXTRA + 13'(8 * q + 4), high, 1'b0, "ISI_EXTRA_HI write");
            kept[q] = {high, low};
        end
        for (int q = 0; q < 4; q++) begin
            expect_read(`SRG_REG_ISI_EXTRA + 13'(8 * q), kept[q][31:0], "ISI_EXTRA_LO readback");
            expect_read(`SRG_REG_ISI_EXTRA + 13'(8 * q + 4), kept[q][63:32],
                        "ISI_EXTRA_HI readback");
            check(isi_extra_flat[64*q+:64] === kept[q], $sformatf(
                  "extra taps output of profile %0d is 0x%016h, expected 0x%016h", q,
                  isi_extra_flat[64*q+:64], kept[q]));
        end

        // Each tap field lands in its own byte
        expect_write(`SRG_REG_ISI_EXTRA + 13'd16, 32'h84_03_82_01, 1'b0, "extra taps 0 and 1");
        expect_write(`SRG_REG_ISI_EXTRA + 13'd20, 32'h88_07_86_05, 1'b0, "extra taps 2 and 3");
        kept[2] = 64'h88_07_86_05_84_03_82_01;
        for (int j = 0; j < 4; j++) begin
            check(isi_extra_flat[128+16*j+:8] === 8'(2 * j + 1) && isi_extra_flat[128+16*j+8+:8] === 8'(8'h82 + 2 * j),
                  $sformatf("extra tap %0d of profile 2 in the wrong field", j));
        end

        // A valid profile refuses writes, the others still take them
        expect_write(`SRG_REG_PROF_VALID, 32'h0a00, 1'b0, "ISI 1 and 3 valid");
        for (int q = 0; q < 4; q++) begin
            low  = extra_word(q, 1'b0, 1);
            high = extra_word(q, 1'b1, 1);
            if (q == 1 || q == 3) begin
                expect_write(`SRG_REG_ISI_EXTRA + 13'(8 * q), low, 1'b1,
                             "ISI_EXTRA_LO write of valid profile");
                expect_write(`SRG_REG_ISI_EXTRA + 13'(8 * q + 4), high, 1'b1,
                             "ISI_EXTRA_HI write of valid profile");
            end else begin
                expect_write(`SRG_REG_ISI_EXTRA + 13'(8 * q), low, 1'b0,
                             "ISI_EXTRA_LO write of invalid profile");
                expect_write(`SRG_REG_ISI_EXTRA + 13'(8 * q + 4), high, 1'b0,
                             "ISI_EXTRA_HI write of invalid profile");
                kept[q] = {high, low};
            end
        end
        for (int q = 0; q < 4; q++) begin
            expect_read(`SRG_REG_ISI_EXTRA + 13'(8 * q), kept[q][31:0], "ISI_EXTRA_LO kept");
            expect_read(`SRG_REG_ISI_EXTRA + 13'(8 * q + 4), kept[q][63:32], "ISI_EXTRA_HI kept");
            check(isi_extra_flat[64*q+:64] === kept[q], $sformatf(
                  "extra taps output of profile %0d is 0x%016h, expected 0x%016h", q,
                  isi_extra_flat[64*q+:64], kept[q]));
        end

        // Clearing the valid bit opens the registers again
        expect_write(`SRG_REG_PROF_VALID, 32'h0000, 1'b0, "ISI bits clear");
        expect_write(`SRG_REG_ISI_EXTRA + 13'd8, 32'h0, 1'b0, "write after the clear");
        expect_read(`SRG_REG_ISI_EXTRA + 13'd8, 32'h0, "ISI_EXTRA_LO after the clear");
        kept[1][31:0] = 32'h0;
        check(isi_extra_flat[64+:64] === kept[1], "extra taps output after the clear");

        // Check that the taps written before are untouched
        for (int p = 0; p < 4; p++) begin
            expect_read(`SRG_REG_ISI_TAPS + 13'(8 * p), 32'h0102_0304 * (p + 1),
                        "taps low after extra tap writes");
            expect_read(`SRG_REG_ISI_TAPS + 13'(8 * p + 4), 32'h1122_3344 + p,
                        "taps high after extra tap writes");
        end
    endtask

    // Estimation controls, pilot sequence and the published estimate
    localparam int MAIN_TAPS_W = `SRG_TAPS * 16;
    localparam logic [31:0] PILOT_SEQ_RESET = 32'h78CC_B400;

    // Frank sequence (1 + j) j^(a b) for symbol 4a + b, as symbol indices
    function automatic logic [31:0] frank_sequence();
        logic [31:0] word = '0;
        logic [1:0]  index[4] = '{2'd0, 2'd1, 2'd3, 2'd2};
        for (int a = 0; a < 4; a++) begin
            for (int b = 0; b < 4; b++) begin
                word[2*(4*a+b)+:2] = index[(a*b)%4];
            end
        end
        return word;
    endfunction

    // ISI_EST as the map defines it: ESTIMATE [1:0], PERIODS [5:4], MODULATION [8]
    function automatic logic [31:0] est_ctrl_word(input int mode, input int periods, input bit psk8 = 1'b0);
        logic [31:0] word = '0;
        word[1:0] = 2'(mode);
        word[5:4] = 2'(periods);
        word[8]   = psk8;
        return word;
    endfunction

    // The packed control: ESTIMATE [1:0], PERIODS [3:2], MODULATION [4]
    function automatic logic [`SRG_EST_CTRL_W-1:0] est_ctrl_flat(input int mode, input int periods,
                                                                 input bit psk8 = 1'b0);
        return {psk8, 2'(periods), 2'(mode)};
    endfunction

    // Register words of an estimate as the map defines them
    function automatic logic [31:0] est_taps_hi_word(input logic [MAIN_TAPS_W-1:0] taps);
        logic [63:0] wide = '0;
        wide[MAIN_TAPS_W-1:0] = taps;
        return wide[63:32];
    endfunction

    task automatic expect_estimate(input logic [MAIN_TAPS_W-1:0] taps, input logic [63:0] extra,
                                   input bit sat, input logic [15:0] tag, input logic [31:0] count,
                                   input string what);
        expect_read(`SRG_REG_EST_TAPS, taps[31:0], {what, ": EST_TAPS_LO"});
        expect_read(`SRG_REG_EST_TAPS + 13'd4, est_taps_hi_word(taps), {what, ": EST_TAPS_HI"});
        expect_read(`SRG_REG_EST_EXTRA, extra[31:0], {what, ": EST_EXTRA_LO"});
        expect_read(`SRG_REG_EST_EXTRA + 13'd4, extra[63:32], {what, ": EST_EXTRA_HI"});
        expect_read(`SRG_REG_EST_INFO, {15'd0, sat, tag}, {what, ": EST_INFO"});
        expect_read(`SRG_REG_EST_COUNT, count, {what, ": EST_COUNT"});
    endtask

    // Drive one estimate for one cycle
    task automatic publish(input logic [MAIN_TAPS_W-1:0] taps, input logic [63:0] extra,
                           input bit sat, input logic [15:0] tag);
        @(posedge clk);
        est_valid <= 1'b1;
        est_taps  <= taps;
        est_extra <= extra;
        est_sat   <= sat;
        est_tag   <= tag;
        @(posedge clk);
        est_valid <= 1'b0;
        est_taps  <= ~taps;
        est_extra <= ~extra;
        est_sat   <= ~sat;
        est_tag   <= ~tag;
    endtask

    task automatic test_estimate();
        logic [31:0] data;
        bit          err;
        int          waits;
        logic [31:0] seq;
        logic [MAIN_TAPS_W-1:0] taps;
        logic [63:0] extra;
        int          published;

        $display("tb_regs: estimation registers");
        check(PILOT_SEQ_RESET == frank_sequence(), "PILOT_SEQ reset value is not the Frank sequence");

        // Reset values
        for (int q = 0; q < 4; q++) begin
            expect_read(`SRG_REG_ISI_EST + 13'(4 * q), 32'd0, "ISI_EST reset");
        end
        expect_read(`SRG_REG_PILOT_SEQ, PILOT_SEQ_RESET, "PILOT_SEQ reset");
        expect_estimate('0, '0, 1'b0, 16'd0, 32'd0, "estimate reset");
        check(isi_est_flat === '0, "estimation controls output after reset");
        check(pilot_seq_cfg === PILOT_SEQ_RESET, "pilot sequence output after reset");

        // ISI_EST of invalid profiles is plain storage, reserved bits read 0.
        // The all-ones reserved pattern sets MODULATION (bit 8) too.
        for (int q = 0; q < 4; q++) begin
            expect_write(`SRG_REG_ISI_EST + 13'(4 * q), 32'hffff_fecc | est_ctrl_word(q, 3 - q, 1'b1), 1'b0,
                         "ISI_EST write");
        end
        for (int q = 0; q < 4; q++) begin
            expect_read(`SRG_REG_ISI_EST + 13'(4 * q), est_ctrl_word(q, 3 - q, 1'b1), "ISI_EST readback");
            check(isi_est_flat[`SRG_EST_CTRL_W*q+:`SRG_EST_CTRL_W] === est_ctrl_flat(q, 3 - q, 1'b1), $sformatf(
                  "estimation control output of profile %0d is 0x%02h", q,
                  isi_est_flat[`SRG_EST_CTRL_W*q+:`SRG_EST_CTRL_W]));
        end
        apb(1'b1, `SRG_REG_ISI_EST, est_ctrl_word(0, 0), data, err, waits);
        check(!err && waits == 0, $sformatf("ISI_EST write err %0d with %0d wait states", err, waits));
        apb(1'b0, `SRG_REG_ISI_EST, 32'd0, data, err, waits);
        check(!err && waits == 0 && data == 32'd0, $sformatf(
              "ISI_EST read 0x%08h err %0d with %0d wait states", data, err, waits));

        // A valid ISI profile refuses the write and keeps its value
        expect_write(`SRG_REG_PROF_VALID, 32'h0500, 1'b0, "ISI 0 and 2 valid");
        for (int q = 0; q < 4; q++) begin
            expect_write(`SRG_REG_ISI_EST + 13'(4 * q), est_ctrl_word(3, 2), (q == 0 || q == 2),
                         "ISI_EST write against the valid bit");
        end
        expect_read(`SRG_REG_ISI_EST, 32'd0, "ISI_EST of valid profile 0 kept");
        expect_read(`SRG_REG_ISI_EST + 13'd4, est_ctrl_word(3, 2), "ISI_EST of invalid profile 1");
        expect_read(`SRG_REG_ISI_EST + 13'd8, est_ctrl_word(2, 1, 1'b1), "ISI_EST of valid profile 2 kept");
        expect_read(`SRG_REG_ISI_EST + 13'd12, est_ctrl_word(3, 2), "ISI_EST of invalid profile 3");
        check(isi_est_flat === {est_ctrl_flat(3, 2), est_ctrl_flat(2, 1, 1'b1), est_ctrl_flat(3, 2), est_ctrl_flat(0, 0)},
              "estimation controls output after refused writes");
        expect_write(`SRG_REG_PROF_VALID, 32'h0000, 1'b0, "ISI bits clear");
        test_modulation();

        // PILOT_SEQ takes any value at any time, with no wait state
        seq = 32'h1b2d_3c4e;
        apb(1'b1, `SRG_REG_PILOT_SEQ, seq, data, err, waits);
        check(!err && waits == 0, $sformatf("PILOT_SEQ write err %0d with %0d wait states", err, waits));
        check(pilot_seq_cfg === seq, "pilot sequence output after write");
        apb(1'b0, `SRG_REG_PILOT_SEQ, 32'd0, data, err, waits);
        check(!err && waits == 0 && data == seq, $sformatf(
              "PILOT_SEQ read 0x%08h err %0d with %0d wait states", data, err, waits));
        expect_write(`SRG_REG_PROF_VALID, 32'h0000, 1'b0, "ISI bits clear");
        expect_write(`SRG_REG_PILOT_SEQ, 32'hffff_ffff, 1'b0, "PILOT_SEQ all ones");
        expect_read(`SRG_REG_PILOT_SEQ, 32'hffff_ffff, "PILOT_SEQ all ones readback");
        expect_write(`SRG_REG_PILOT_SEQ, PILOT_SEQ_RESET, 1'b0, "PILOT_SEQ back to reset value");

        // One pulse loads every estimate register at one edge
        published = 0;
        taps  = '0;
        extra = 64'hf1e2_d3c4_b5a6_9788;
        for (int k = 0; k < MAIN_TAPS_W / 8; k++) begin
            taps[8*k+:8] = 8'(8'h81 + 19 * k);
        end
        est_taps  <= taps;
        est_extra <= extra;
        est_sat   <= 1'b1;
        est_tag   <= 16'hbeef;
        repeat (3) @(posedge clk);
        @(negedge clk);
        check(u_dut.u_est.est_count_reg == 0 && u_dut.u_est.est_tag_reg == 0,
              "estimate registers loaded without a pulse");
        @(posedge clk);
        est_valid <= 1'b1;
        @(negedge clk);
        check(u_dut.u_est.est_count_reg == 0, "EST_COUNT moved before the pulse edge");
        @(posedge clk);
        est_valid <= 1'b0;
        est_taps  <= '0;
        est_extra <= '0;
        est_sat   <= 1'b0;
        est_tag   <= '0;
        @(negedge clk);
        published++;
        check(u_dut.u_est.est_taps_reg === taps && u_dut.u_est.est_extra_reg === extra
              && u_dut.u_est.est_sat_reg === 1'b1 && u_dut.u_est.est_tag_reg === 16'hbeef
              && u_dut.u_est.est_count_reg === 32'd1, "estimate registers not all loaded at the pulse edge");
        expect_estimate(taps, extra, 1'b1, 16'hbeef, 32'(published), "first estimate");

        // Read-only: writes are refused and change nothing
        for (int r = 0; r < 6; r++) begin
            expect_write(`SRG_REG_EST_TAPS + 13'(4 * r), 32'h0, 1'b1, "estimate register write");
        end
        expect_estimate(taps, extra, 1'b1, 16'hbeef, 32'(published), "estimate after refused writes");

        // Pulses in consecutive cycles count each, the last values stay
        publish(~taps, ~extra, 1'b0, 16'h1234);
        published++;
        @(posedge clk);
        est_valid <= 1'b1;
        est_taps  <= taps ^ 'h5a;
        est_extra <= extra ^ 64'h5a;
        est_sat   <= 1'b0;
        est_tag   <= 16'h0042;
        @(posedge clk);
        est_tag   <= 16'h0043;
        est_sat   <= 1'b1;
        @(posedge clk);
        est_valid <= 1'b0;
        published += 2;
        expect_estimate(taps ^ 'h5a, extra ^ 64'h5a, 1'b1, 16'h0043, 32'(published),
                        "back-to-back estimates");

        // Every tap field of the map, the reduced build's tap 3 reads zero
        publish('1, '1, 1'b0, 16'hffff);
        published++;
        expect_read(`SRG_REG_EST_TAPS, 32'hffff_ffff, "EST_TAPS_LO all ones");
`ifdef SRG_REDUCED
        expect_read(`SRG_REG_EST_TAPS + 13'd4, 32'h0000_ffff, "EST_TAPS_HI without tap 3");
`else
        expect_read(`SRG_REG_EST_TAPS + 13'd4, 32'hffff_ffff, "EST_TAPS_HI all ones");
`endif
        expect_read(`SRG_REG_EST_EXTRA, 32'hffff_ffff, "EST_EXTRA_LO all ones");
        expect_read(`SRG_REG_EST_EXTRA + 13'd4, 32'hffff_ffff, "EST_EXTRA_HI all ones");
        expect_read(`SRG_REG_EST_INFO, 32'h0000_ffff, "EST_INFO without SAT");
        expect_read(`SRG_REG_EST_COUNT, 32'(published), "EST_COUNT");

        // EST_COUNT wraps, seen on the narrow instance
        use_small = 1'b1;
        expect_read(`SRG_REG_EST_COUNT, 32'(published % (1 << SMALL_CNT_W)), "narrow EST_COUNT");
        while (published % (1 << SMALL_CNT_W) != 0) begin
            publish(taps, extra, 1'b0, 16'(published));
            published++;
        end
        expect_read(`SRG_REG_EST_COUNT, 32'd0, "narrow EST_COUNT wrapped to 0");
        publish(taps, extra, 1'b0, 16'(published));
        published++;
        expect_read(`SRG_REG_EST_COUNT, 32'd1, "narrow EST_COUNT after the wrap");
        use_small = 1'b0;
        expect_read(`SRG_REG_EST_COUNT, 32'(published), "EST_COUNT does not wrap early");
    endtask

    // MODULATION (ISI_EST bit 8, bit 4 of the packed control): plain storage
    // alone and beside the other fields while the profile is invalid, locked
    // in both values while it is valid, with PSLVERR and no field changed
    task automatic test_modulation();
        logic [31:0] word;
        $display("tb_regs: MODULATION field");
        for (int q = 0; q < 4; q++) begin
            expect_write(`SRG_REG_ISI_EST + 13'(4 * q), 32'h0000_0100, 1'b0, "MODULATION alone");
        end
        for (int q = 0; q < 4; q++) begin
            expect_read(`SRG_REG_ISI_EST + 13'(4 * q), 32'h0000_0100, "MODULATION alone read back");
            check(isi_est_flat[`SRG_EST_CTRL_W*q+:`SRG_EST_CTRL_W] === est_ctrl_flat(0, 0, 1'b1),
                  $sformatf("MODULATION alone of profile %0d in the packed control", q));
            check(isi_est_flat[`SRG_EST_CTRL_W*q+`SRG_EST_MOD] === `SRG_MOD_8PSK,
                  $sformatf("SRG_EST_MOD of profile %0d", q));
        end
        for (int q = 0; q < 4; q++) begin
            expect_write(`SRG_REG_ISI_EST + 13'(4 * q), ~32'h0000_0100, 1'b0, "every bit but MODULATION");
            expect_read(`SRG_REG_ISI_EST + 13'(4 * q), est_ctrl_word(3, 3, 1'b0), "MODULATION cleared beside the other fields");
        end

        // Profiles 0 and 1 hold QPSK, 2 and 3 hold 8PSK, then 1 and 2 are made
        // valid and every profile is written with the other modulation
        for (int q = 0; q < 4; q++) begin
            expect_write(`SRG_REG_ISI_EST + 13'(4 * q), est_ctrl_word(q, q, q >= 2), 1'b0, "MODULATION before the lock");
        end
        expect_write(`SRG_REG_PROF_VALID, 32'h0600, 1'b0, "ISI 1 and 2 valid");
        for (int q = 0; q < 4; q++) begin
            word = est_ctrl_word(3 - q, 3 - q, q < 2);
            expect_write(`SRG_REG_ISI_EST + 13'(4 * q), word, (q == 1 || q == 2), "MODULATION against the valid bit");
        end
        for (int q = 0; q < 4; q++) begin
            if (q == 1 || q == 2) begin
                expect_read(`SRG_REG_ISI_EST + 13'(4 * q), est_ctrl_word(q, q, q >= 2), "MODULATION of a valid profile kept");
                check(isi_est_flat[`SRG_EST_CTRL_W*q+:`SRG_EST_CTRL_W] === est_ctrl_flat(q, q, q >= 2),
                      $sformatf("packed control of valid profile %0d kept", q));
            end else begin
                expect_read(`SRG_REG_ISI_EST + 13'(4 * q), est_ctrl_word(3 - q, 3 - q, q < 2), "MODULATION of an invalid profile");
                check(isi_est_flat[`SRG_EST_CTRL_W*q+:`SRG_EST_CTRL_W] === est_ctrl_flat(3 - q, 3 - q, q < 2),
                      $sformatf("packed control of invalid profile %0d", q));
            end
        end

        // Cleared valid bits free the field again
        expect_write(`SRG_REG_PROF_VALID, 32'h0000, 1'b0, "ISI bits clear");
        for (int q = 0; q < 4; q++) begin
            expect_write(`SRG_REG_ISI_EST + 13'(4 * q), est_ctrl_word(0, 0, q == 1), 1'b0, "MODULATION after the lock");
            expect_read(`SRG_REG_ISI_EST + 13'(4 * q), est_ctrl_word(0, 0, q == 1), "MODULATION after the lock read back");
        end
        check(isi_est_flat === {est_ctrl_flat(0, 0), est_ctrl_flat(0, 0), est_ctrl_flat(0, 0, 1'b1), est_ctrl_flat(0, 0)},
              "packed controls after the lock");
    endtask

    // Reset clears the estimation registers
    task automatic test_estimate_reset();
        $display("tb_regs: estimation registers over reset");
        expect_write(`SRG_REG_ISI_EST + 13'd4, 32'h131, 1'b0, "ISI_EST with MODULATION before reset");
        expect_write(`SRG_REG_PILOT_SEQ, 32'h0123_4567, 1'b0, "PILOT_SEQ before reset");
        publish('1, '1, 1'b1, 16'h7777);
        expect_read(`SRG_REG_EST_INFO, 32'h0001_7777, "EST_INFO before reset");
        @(posedge clk);
        rst_n <= 1'b0;
        repeat (2) @(posedge clk);
        rst_n <= 1'b1;
        @(negedge clk);
        check(isi_est_flat === '0 && pilot_seq_cfg === PILOT_SEQ_RESET,
              "estimation control outputs after reset");
        for (int q = 0; q < 4; q++) begin
            expect_read(`SRG_REG_ISI_EST + 13'(4 * q), 32'd0, "ISI_EST after reset");
        end
        expect_read(`SRG_REG_PILOT_SEQ, PILOT_SEQ_RESET, "PILOT_SEQ after reset");
        expect_estimate('0, '0, 1'b0, 16'd0, 32'd0, "estimate after reset");
    endtask

    // Abort pulse and flush
    task automatic test_control();
        int pulses;
        $display("tb_regs: abort pulse, flush and EMPTY");
        pulses = abort_pulses;
        expect_write(`SRG_REG_CTRL, 32'h3, 1'b0, "CTRL enable and abort");
        repeat (3) @(posedge clk);
        check(abort_pulses == pulses + 1, $sformatf("abort gave %0d pulses", abort_pulses - pulses
              ));
        check(ctrl_enable, "enable kept with abort");
        expect_read(`SRG_REG_CTRL, 32'h1, "ABORT reads 0");

        // EMPTY while FLUSH and idle
        idle <= 1'b0;
        expect_write(`SRG_REG_CTRL, 32'h5, 1'b0, "CTRL flush");
        check(ctrl_flush, "flush output");
        expect_read(`SRG_REG_IRQ_STATUS, 32'h0, "no EMPTY while busy");
        idle <= 1'b1;
        repeat (2) @(posedge clk);
        expect_read(`SRG_REG_IRQ_STATUS, 32'h4, "EMPTY while flush and idle");
        expect_write(`SRG_REG_IRQ_STATUS, 32'h4, 1'b0, "EMPTY clear");
        expect_read(`SRG_REG_IRQ_STATUS, 32'h4, "EMPTY set again while flush and idle");
        expect_write(`SRG_REG_CTRL, 32'h1, 1'b0, "CTRL unflush");
        expect_write(`SRG_REG_IRQ_STATUS, 32'h4, 1'b0, "EMPTY clear");
        expect_read(`SRG_REG_IRQ_STATUS, 32'h0, "EMPTY stays clear without flush");
        expect_write(`SRG_REG_CTRL, 32'h0, 1'b0, "CTRL clear");
    endtask

    // Interrupt status, masking and set-wins
    task automatic test_irq();
        logic [31:0] rdata;
        bit          err;
        int          waits;

        $display("tb_regs: interrupt status, masking and set-wins");
        stat_event(0, 1'b1, 3);
        expect_read(`SRG_REG_IRQ_STATUS, 32'h1, "FRAME_DONE after decoded status");
        check(!irq, "irq while masked");
        expect_write(`SRG_REG_IRQ_ENABLE, 32'h1, 1'b0, "enable FRAME_DONE");
        @(negedge clk);
        check(irq, "irq when enabled");
        expect_write(`SRG_REG_IRQ_ENABLE, 32'h6, 1'b0, "enable only REJECT and EMPTY");
        @(negedge clk);
        check(!irq, "irq with FRAME_DONE masked");
        stat_event(3, 1'b0, 0);
        expect_read(`SRG_REG_IRQ_STATUS, 32'h3, "REJECT after short frame");
        @(negedge clk);
        check(irq, "irq on REJECT");
        stat_event(5, 1'b0, 0);
        expect_write(`SRG_REG_IRQ_STATUS, 32'h2, 1'b0, "REJECT clear");
        expect_read(`SRG_REG_IRQ_STATUS, 32'h1, "only FRAME_DONE left");
        @(negedge clk);
        check(!irq, "irq after REJECT clear");

        // Clear FRAME_DONE in the cycle of a new status word
        fork
            apb(1'b1, `SRG_REG_IRQ_STATUS, 32'h7, rdata, err, waits);
            begin
                @(posedge clk);
                @(posedge clk);
                ev_stat_valid  <= 1'b1;
                ev_stat_result <= 3'd4;
                @(posedge clk);
                ev_stat_valid <= 1'b0;
                count_rejected++;
            end
        join
        check(waits == 0, "IRQ_STATUS write had wait states");
        expect_read(`SRG_REG_IRQ_STATUS, 32'h3, "set wins over clear");
        expect_write(`SRG_REG_IRQ_STATUS, 32'h7, 1'b0, "clear all");
        expect_read(`SRG_REG_IRQ_STATUS, 32'h0, "all clear");
        expect_write(`SRG_REG_IRQ_ENABLE, 32'h0, 1'b0, "mask all");
    endtask

    // Reset in the middle of operation drops irq at once and clears state
    task automatic test_reset_again();
        $display("tb_regs: reset while irq is high");
        for (int q = 0; q < 4; q++) begin
            expect_write(`SRG_REG_ISI_TAPS + 13'(8 * q), 32'h5566_7788 + q, 1'b0, "taps before reset");
            expect_write(`SRG_REG_ISI_EXTRA + 13'(8 * q), 32'h1357_9bdf + q, 1'b0,
                         "extra taps low before reset");
            expect_write(`SRG_REG_ISI_EXTRA + 13'(8 * q + 4), 32'hfdb9_7531 - q, 1'b0,
                         "extra taps high before reset");
        end
        check(isi_extra_flat[63:0] === 64'hfdb9_7531_1357_9bdf, "extra taps before reset");
        expect_write(`SRG_REG_IRQ_ENABLE, 32'h1, 1'b0, "enable FRAME_DONE");
        expect_write(`SRG_REG_CTRL, 32'h5, 1'b0, "enable and flush");
        stat_event(0, 1'b0, 1);
        @(negedge clk);
        check(irq, "irq before reset");
        @(posedge clk);
        rst_n <= 1'b0;
        @(negedge clk);
        check(!irq, "irq high in the first cycle of reset");
        @(posedge clk);
        rst_n <= 1'b1;
        @(negedge clk);
        check(!irq && !ctrl_enable && !ctrl_flush && code_valid == 4'd0 && isi_valid == 4'd0,
              "state after reset");
        expect_read(`SRG_REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after reset");
        expect_read(`SRG_REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after reset");
        expect_read(`SRG_REG_PROF_VALID, 32'h0, "PROF_VALID after reset");
        for (int i = 0; i < 6; i++) begin
            expect_read(`SRG_REG_CNT_ADMITTED + 13'(4 * i), 32'd0, "counter after reset");
        end
        check(isi_extra_flat === '0, "extra taps output after reset");
        for (int q = 0; q < 4; q++) begin
            expect_read(`SRG_REG_ISI_EXTRA + 13'(8 * q), 32'd0, "ISI_EXTRA_LO after reset");
            expect_read(`SRG_REG_ISI_EXTRA + 13'(8 * q + 4), 32'd0, "ISI_EXTRA_HI after reset");
            expect_read(`SRG_REG_ISI_TAPS + 13'(8 * q), 32'h5566_7788 + q, "taps kept over reset");
        end
    endtask

    // Counters: increments, clear by write, and the clearing cycle's event
    task automatic test_counters();
        logic [31:0] rdata;
        bit          err;
        int          waits;
        int          results[6] = '{0, 1, 2, 3, 4, 5};

        $display("tb_regs: counters");
        for (int i = 0; i < 40; i++) begin
            if (rand_range(0, 1) == 1) begin
                admit_event();
            end
            stat_event(results[rand_range(0, 5)], rand_range(0, 1) == 1, rand_range(1, 32));
        end
        expect_read(`SRG_REG_CNT_ADMITTED, count_admitted, "CNT_ADMITTED");
        expect_read(`SRG_REG_CNT_DECODED, count_decoded, "CNT_DECODED");
        expect_read(`SRG_REG_CNT_CONVERGED, count_converged, "CNT_CONVERGED");
        expect_read(`SRG_REG_CNT_REJECTED, count_rejected, "CNT_REJECTED");
        expect_read(`SRG_REG_CNT_ABORTED, count_aborted, "CNT_ABORTED");
        expect_read(`SRG_REG_CNT_ITERS, count_iters, "CNT_ITERS");

        // Reads leave counters alone, any write clears
        expect_read(`SRG_REG_CNT_DECODED, count_decoded, "CNT_DECODED read twice");
        for (int i = 0; i < 6; i++) begin
            expect_write(`SRG_REG_CNT_ADMITTED + 13'(4 * i), 32'h1234_5678, 1'b0, "counter clear");
            expect_read(`SRG_REG_CNT_ADMITTED + 13'(4 * i), 32'd0, "counter after clear");
        end

        // An event in the clearing cycle is counted
        fork
            apb(1'b1, `SRG_REG_CNT_ADMITTED, 32'd0, rdata, err, waits);
            begin
                @(posedge clk);
                @(posedge clk);
                ev_admit <= 1'b1;
                @(posedge clk);
                ev_admit <= 1'b0;
            end
        join
        expect_read(`SRG_REG_CNT_ADMITTED, 32'd1, "admission in the clearing cycle");
        expect_write(`SRG_REG_CNT_ADMITTED, 32'd0, 1'b0, "counter clear");

        // Events land one cycle late, so the cycle before the clear counts too
        fork
            apb(1'b1, `SRG_REG_CNT_DECODED, 32'd0, rdata, err, waits);
            begin
                @(posedge clk);
                ev_stat_valid  <= 1'b1;
                ev_stat_result <= 3'd0;
                @(posedge clk);
                ev_stat_valid <= 1'b0;
            end
        join
        expect_read(`SRG_REG_CNT_DECODED, 32'd1, "status word in the cycle before the clear");
        fork
            apb(1'b1, `SRG_REG_CNT_DECODED, 32'd0, rdata, err, waits);
            begin
                ev_stat_valid  <= 1'b1;
                ev_stat_result <= 3'd0;
                @(posedge clk);
                ev_stat_valid <= 1'b0;
            end
        join
        expect_read(`SRG_REG_CNT_DECODED, 32'd0, "status word two cycles before the clear");
        expect_write(`SRG_REG_CNT_DECODED, 32'd0, 1'b0, "counter clear");
        count_admitted  = 0;
        count_decoded   = 0;
        count_converged = 0;
        count_rejected  = 0;
        count_aborted   = 0;
        count_iters     = 0;

        // Saturation on the narrow instance
        use_small       = 1'b1;
        for (int i = 0; i < 6; i++) begin
            expect_write(`SRG_REG_CNT_ADMITTED + 13'(4 * i), 32'd0, 1'b0, "narrow counter clear");
        end
        for (int i = 0; i < 20; i++) begin
            admit_event();
            stat_event(0, 1'b1, 13);
            stat_event(3, 1'b0, 0);
            stat_event(5, 1'b0, 0);
        end
        for (int i = 0; i < 6; i++) begin
            expect_read(`SRG_REG_CNT_ADMITTED + 13'(4 * i), 32'hf, "narrow counter saturated");
        end
        expect_write(`SRG_REG_CNT_ITERS, 32'd0, 1'b0, "narrow CNT_ITERS clear");
        stat_event(0, 1'b0, 32);
        expect_read(`SRG_REG_CNT_ITERS, 32'hf, "narrow CNT_ITERS saturated by one large step");
        use_small       = 1'b0;
        count_admitted  = 0;
        count_decoded   = 0;
        count_converged = 0;
        count_rejected  = 0;
        count_aborted   = 0;
        count_iters     = 0;
        for (int i = 0; i < 6; i++) begin
            expect_write(`SRG_REG_CNT_ADMITTED + 13'(4 * i), 32'd0, 1'b0, "counter clear");
        end
    endtask

    // Legal and illegal profiles against the model
    int case_count = 0;

    task automatic test_random_profiles(input int rounds);
        code_t code;
        int    mask;
        int    prof;
        int    flaws;

        $display("tb_regs: %0d random profiles against the model", rounds);
        for (int round = 0; round < rounds; round++) begin
            code  = legal_code();
            flaws = round % 16;

            // Break the header or the list in one of several ways
            case (flaws)
                1: code.zdiv = rand_range(0, 1) == 1 ? 0 : rand_range(9, 15);
                2: code.nb = rand_range(0, 1) == 1 ? rand_range(0, 1) : rand_range(65, 127);
                3: code.mb = rand_range(0, 1) == 1 ? 0 : rand_range(code.nb, 31);
                4: code.nent = rand_range(0, 1) == 1 ? 0 : rand_range(257, 511);
                5: code.ilv = 3;
                6: code.scale = rand_range(0, 1) == 1 ? 0 : rand_range(17, 31);
                7: code.ent[rand_range(0, code.nent-1)][`SRG_ENT_COL] = 6'(rand_range(code.nb, 63));
                8:
                code.ent[rand_range(0, code.nent-1)][`SRG_ENT_SHIFT] =
                    8'(rand_range(code.zdiv * 32, 255 > code.zdiv * 32 ? 255 : code.zdiv * 32));
                9: code.ent[code.nent-1][`SRG_ENT_LAST] = 1'b0;
                10: code.ent[rand_range(0, code.nent-1)] = code.ent[rand_range(0, code.nent-1)];
                11: code.nent = rand_range(1, code.nent);
                12: code.ent[rand_range(0, code.nent-1)][`SRG_ENT_LAST] = 1'b1;
                13: code.ent[rand_range(0, NENT_MAX-1)] = 15'(rand32());
                default: ;
            endcase
            mask = model_check(code);
            prof = rand_range(0, 3);
            if (code_valid[prof]) begin
                invalidate(prof);
            end
            load_code(prof, code, NENT_MAX);
            validate(prof, code, mask, $sformatf("random profile %0d flaw %0d", round, flaws));
            if ((round + 1) % 16 == 0) begin
                $display("tb_regs: %0d random profiles, %0d checks, %0d errors", round + 1, checks,
                         errors);
            end
        end
    endtask

    // Profiles built to fail one check each, with the bit they must set
    task automatic test_directed_profiles();
        code_t code;
        code_t base;
        int    mask;
        int    want;

        $display("tb_regs: one profile per check bit");
        for (int bit_index = 0; bit_index < `SRG_CHK_W; bit_index++) begin
            base = legal_code();
            while (bit_index == `SRG_CHK_UNUSED && base.nb + (1 << base.ilv) > 64) begin
                base = legal_code();
            end
            code = base;
            case (bit_index)
                `SRG_CHK_ZDIV:   code.zdiv = 9;
                `SRG_CHK_NB:     code.nb = 65;
                `SRG_CHK_MB:     code.mb = code.nb;
                `SRG_CHK_NMAX: begin
                    code.zdiv = 8;
                    code.nb   = 65;
                end
                `SRG_CHK_NENT:   code.nent = 300;
                `SRG_CHK_ILV:    code.ilv = 3;
                `SRG_CHK_SCALE:  code.scale = 17;
                `SRG_CHK_COL:    code.ent[0][`SRG_ENT_COL] = 6'(code.nb);
                `SRG_CHK_SHIFT: begin
                    code.zdiv = code.zdiv == 8 ? 7 : code.zdiv;
                    code.ent[0][`SRG_ENT_SHIFT] = 8'(code.zdiv * 32);
                end
                `SRG_CHK_ROW_DEG: begin
                    code.zdiv = 1;
                    code.nb   = 40;
                    code.ilv  = 0;
                    code.mb   = 2;
                    code.nent = 41;
                    for (int e = 0; e < 33; e++) begin
                        code.ent[e] = ent_word(e, 0, e == 32);
                    end
                    for (int e = 33; e < 41; e++) begin
                        code.ent[e] = ent_word(e - 1, 0, e == 40);
                    end
                end
                `SRG_CHK_LAYERS: code.mb = code.mb > 1 ? code.mb - 1 : 2;
                `SRG_CHK_REPEAT: code.ent[1][`SRG_ENT_COL] = code.ent[0][`SRG_ENT_COL];
                `SRG_CHK_UNUSED: code.nb = code.nb + (1 << code.ilv);
                default:         ;
            endcase
            if (bit_index == `SRG_CHK_REPEAT && code.ent[0][`SRG_ENT_LAST]) begin
                code.ent[0][`SRG_ENT_LAST] = 1'b0;
                code.ent[1][`SRG_ENT_LAST] = 1'b1;
            end
            mask = model_check(code);
            want = 1 << bit_index;
            check((mask & want) == want, $sformatf(
                  "model mask 0x%04h lacks check %0d", mask, bit_index));
            if (code_valid[1]) begin
                invalidate(1);
            end
            load_code(1, code, NENT_MAX);
            validate(1, code, mask, $sformatf("check %0d profile", bit_index));
        end
    endtask

    // Case files written for the checks, each naming its expected mask
    task automatic test_case_files(input string list);
        int           list_file;
        int           file;
        string        name;
        string        line;
        code_t        code;
        int           words;
        int           full_mask;
        int           reduced_mask;
        int           file_mask;
        bit           have_expect;
        int           want;
        logic  [31:0] word;

        list_file = $fopen(list, "r");
        if (list_file == 0) begin
            check(1'b0, $sformatf("case list %s missing", list));
            return;
        end
        while ($fgets(
            name, list_file
        ) > 0) begin
            name = name.substr(0, name.len() - 2);
            file = $fopen(name, "r");
            if (file == 0) begin
                check(1'b0, $sformatf("case file %s missing", name));
                continue;
            end
            words = 0;
            full_mask = 0;
            reduced_mask = 0;
            have_expect = 1'b0;
            for (int e = 0; e < NENT_MAX; e++) begin
                code.ent[e] = '0;
            end
            while ($fgets(
                line, file
            ) > 0) begin
                if (line.len() >= 2 && line.substr(0, 1) == "//") begin
                    if ($sscanf(
                            line,
                            "// expected CHECK_ERR full 0x%h reduced 0x%h",
                            full_mask,
                            reduced_mask
                        ) == 2) begin
                        have_expect = 1'b1;
`ifdef SRG_REDUCED
                        file_mask = reduced_mask;
`else
                        file_mask = full_mask;
`endif
                    end
                    continue;
                end
                if ($sscanf(line, "%h", word) != 1) begin
                    continue;
                end
                if (words == 0) begin
                    code.zdiv  = int'(word[`SRG_HDR_ZDIV]);
                    code.nb    = int'(word[`SRG_HDR_NB]);
                    code.mb    = int'(word[`SRG_HDR_MB]);
                    code.ilv   = int'(word[`SRG_HDR_ILV]);
                    code.scale = int'(word[`SRG_HDR_SCALE]);
                    code.nent  = int'(word[`SRG_HDR_NENT]);
                end else if (words <= NENT_MAX) begin
                    code.ent[words-1] = word[14:0];
                end
                words++;
            end
            $fclose(file);
            want = model_check(code);
            if (have_expect) begin
                check(file_mask == want, $sformatf(
                      "%s: model mask 0x%04h, file says 0x%04h", name, want, file_mask));
            end
            if (code_valid[2]) begin
                invalidate(2);
            end
            load_code(2, code, NENT_MAX);
            validate(2, code, want, name);
            case_count++;
            $display("tb_regs: case %s mask 0x%04h, %0d checks, %0d errors", name, want, checks,
                     errors);
        end
        $fclose(list_file);
        check(case_count > 0, "no case file was read");
    endtask

    // PROF_VALID against the ingress copy
    task automatic test_copy();
        code_t        code;
        code_t        other;
        logic  [31:0] rdata;
        logic  [31:0] value;
        bit           err;
        int           waits;
        int           read_waits;

        $display("tb_regs: valid bits against the copy");
        expect_write(`SRG_REG_CTRL, 32'h1, 1'b0, "CTRL enable for the copy");
        for (int p = 0; p < 4; p++) begin
            if (code_valid[p]) begin
                invalidate(p);
            end
        end
        code = legal_code();
        load_code(1, code, NENT_MAX);
        validate(1, code, model_check(code), "copy profile");
        check(code_valid[1], "profile 1 valid for the copy");
        expect_write(`SRG_REG_PROF_VALID, 32'h0f02, 1'b0, "ISI bits set");
        check(isi_valid == 4'hf, "ISI valid outputs");

        // A clear waits for the copy, ISI and other bits do not hold it up
        fork
            copy_profile(1, 200);
            begin
                repeat (20) @(posedge clk);
                apb(1'b1, `SRG_REG_PROF_VALID, 32'h0000, rdata, err, waits);
            end
            begin
                repeat (30) @(posedge clk);
                check(code_valid[1], "profile cleared during its copy");
                check(isi_valid == 4'hf, "ISI bits changed before the code clear ended");
            end
        join
        check(!err, "clear during copy refused");
        check(waits >= 150, $sformatf("clear during copy waited only %0d cycles", waits));
        check(code_valid == 4'd0 && isi_valid == 4'd0, "bits after the clear");

        // An ISI clear during a copy of another profile does not wait
        validate(1, code, model_check(code), "copy profile again");
        expect_write(`SRG_REG_PROF_VALID, 32'h0102, 1'b0, "ISI bit set");
        fork
            copy_profile(1, 100);
            begin
                repeat (10) @(posedge clk);
                apb(1'b1, `SRG_REG_PROF_VALID, 32'h0002, rdata, err, waits);
                check(waits == 0, $sformatf("ISI clear waited %0d cycles", waits));
                check(isi_valid == 4'd0 && code_valid[1], "ISI clear with code bit kept");

                // An entry read of the profile under copy waits for the port
                apb(1'b0, `SRG_REG_CODE_ENT + 13'h400 + 13'd80, 32'd0, rdata, err, read_waits);
                check(!err && rdata == {17'd0, code.ent[20]}, $sformatf(
                      "entry read during copy gave 0x%08h err %0d, expected 0x%04h",
                      rdata,
                      err,
                      code.ent[20]
                      ));
                check(read_waits > 0, "entry read during copy had no wait");
            end
        join

        // Entries of other profiles share the port: reads wait, writes do not
        fork
            copy_profile(1, 100);
            begin
                repeat (10) @(posedge clk);
                apb(1'b1, `SRG_REG_CODE_ENT + 13'h800 + 13'd28, 32'h1234, rdata, err, waits);
                check(!err && waits == 0, $sformatf(
                      "entry write during a copy of another profile: err %0d, %0d waits", err, waits));
                apb(1'b0, `SRG_REG_CODE_ENT + 13'h800 + 13'd28, 32'd0, rdata, err, read_waits);
                check(!err && rdata == 32'h1234, $sformatf(
                      "entry read during a copy of another profile gave 0x%08h err %0d", rdata, err));
                check(read_waits > 1, $sformatf(
                      "entry read during a copy of another profile waited %0d cycles", read_waits));
            end
        join
        ent_model[2][7] = 15'h1234;

        // A walk waits while a copy holds the port
        other = legal_code();
        load_code(2, other, NENT_MAX);
        fork
            copy_profile(1, 200);
            begin
                repeat (5) @(posedge clk);
                apb(1'b1, `SRG_REG_PROF_VALID, 32'h0006, rdata, err, waits);
            end
        join
        check(err == (model_check(other) != 0), $sformatf("walk during a copy: PSLVERR %0d", err));
        check(waits > 195 && waits <= VALID_CYCLES + 200, $sformatf(
              "walk during a copy took %0d cycles", waits));
        expect_read(`SRG_REG_CHECK_ERR, model_check(other), "walk during a copy");
        check(code_valid == (model_check(other) == 0 ? 4'h6 : 4'h2), "valid bits after a walk during a copy");

        // A clear that meets an admission in its setup cycle waits for the copy
        fork
            apb(1'b1, `SRG_REG_PROF_VALID, 32'h0000, rdata, err, waits);
            begin
                @(posedge clk);
                ev_admit <= 1'b1;
                @(posedge clk);
                ev_admit      <= 1'b0;
                copy_busy     <= 1'b1;
                copy_code_sel <= 2'd1;
                check(code_valid[1], "valid bit cleared in the admission cycle");
                copy_profile(1, 16);
            end
        join
        check(waits >= 16, $sformatf("clear with an admission waited %0d cycles", waits));
        check(code_valid == 4'd0, "clear after the admission's copy");

        // Writes to a valid profile are refused and change nothing
        validate(1, code, model_check(code), "profile for refused writes");
        expect_write(`SRG_REG_CODE_HDR + 13'd4, 32'h0, 1'b1, "header write of valid profile");
        expect_read(`SRG_REG_CODE_HDR + 13'd4, hdr_word(code), "header kept");
        expect_write(`SRG_REG_CODE_ENT + 13'h400 + 13'd8, 32'h7fff, 1'b1,
                     "entry write of valid profile");
        expect_read(`SRG_REG_CODE_ENT + 13'h400 + 13'd8, {17'd0, code.ent[2]}, "entry kept");
        expect_write(`SRG_REG_PROF_VALID, 32'h0202, 1'b0, "ISI 1 valid");
        expect_write(`SRG_REG_ISI_TAPS + 13'd8, 32'h0, 1'b1, "taps write of valid ISI profile");
        expect_write(`SRG_REG_ISI_TAPS + 13'd12, 32'h0, 1'b1,
                     "taps high write of valid ISI profile");
        expect_write(`SRG_REG_ISI_TAPS + 13'd16, 32'h5, 1'b0, "taps write of invalid ISI profile");
        expect_write(`SRG_REG_PROF_VALID, 32'h0000, 1'b0, "clear all");
        expect_write(`SRG_REG_CTRL, 32'h0, 1'b0, "CTRL clear");
    endtask

    // Several profiles in one write
    task automatic test_multi();
        code_t        good;
        code_t        bad;
        logic  [31:0] rdata;
        bit           err;
        int           waits;
        int           mask;

        $display("tb_regs: two profiles set by one write");
        good = legal_code();
        bad = legal_code();
        bad.scale = 0;
        mask = model_check(bad);
        load_code(0, good, NENT_MAX);
        load_code(3, bad, NENT_MAX);
        apb(1'b1, `SRG_REG_PROF_VALID, 32'h0009, rdata, err, waits);
        check(err, "mixed write without PSLVERR");
        check(code_valid == 4'h1, $sformatf("mixed write left valid 0x%h", code_valid));
        expect_read(`SRG_REG_CHECK_ERR, mask, "CHECK_ERR of the failing profile");
        check(waits <= 2 * VALID_CYCLES, $sformatf("two walks took %0d cycles", waits));

        // A write that sets no new code bit leaves CHECK_ERR alone
        expect_write(`SRG_REG_PROF_VALID, 32'h0001, 1'b0, "rewrite of a valid bit");
        expect_read(`SRG_REG_CHECK_ERR, mask, "CHECK_ERR kept");
        expect_write(`SRG_REG_PROF_VALID, 32'h0000, 1'b0, "clear all");
    endtask

    // Longest list: 256 entries in one layer group
    task automatic test_longest();
        code_t        code;
        logic  [31:0] rdata;
        bit           err;
        int           waits;

        $display("tb_regs: longest list");
        code.zdiv  = 1;
        code.nb    = 64;
        code.mb    = 8;
        code.ilv   = 0;
        code.scale = 16;
        code.nent  = 256;
        for (int e = 0; e < 256; e++) begin
            code.ent[e] = ent_word(e % 64, e % 32, (e % 32) == 31);
        end
        load_code(0, code, NENT_MAX);
        apb(1'b1, `SRG_REG_PROF_VALID, 32'h0001, rdata, err, waits);
        check(!err && code_valid[0], "longest list refused");
        check(model_check(code) == 0, "longest list refused by the model");
        check(waits <= VALID_CYCLES, $sformatf("longest list took %0d cycles", waits));
        $display("tb_regs: longest list took %0d wait states", waits);
        invalidate(0);
    endtask

    initial begin
        int    seed;
        string case_list;

        seed = 1;
        void'($value$plusargs("seed=%d", seed));
        rng_state = 32'h2545_f491 ^ seed;
        if (rng_state == 0) begin
            rng_state = 1;
        end
`ifdef SRG_REDUCED
        srg_dpi_build(2, 2048);
`else
        srg_dpi_build(3, 16384);
`endif
        $display("tb_regs: N up to %0d, seed %0d", NMAX, seed);

        test_reset();
        if ($value$plusargs("cases=%s", case_list)) begin
            test_case_files(case_list);
        end else begin
            test_map();
            test_extra();
            test_estimate();
            test_control();
            test_irq();
            test_counters();
            test_directed_profiles();
            test_random_profiles(64);
            test_copy();
            test_multi();
            test_longest();
            test_reset_again();
            test_estimate_reset();
        end
        repeat (4) @(posedge clk);

        if (checks == 0) begin
            $error("tb_regs: nothing was checked");
        end
        if (errors != 0 || srg_chk_pkg::failures != 0) begin
            $error("tb_regs: FAIL, %0d errors in %0d checks, %0d assertion failures", errors,
                   checks, srg_chk_pkg::failures);
        end else begin
            $display("tb_regs: PASS, %0d checks", checks);
        end
        $finish;
    end

endmodule
