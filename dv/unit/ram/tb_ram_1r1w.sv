// Two-port RAM wrapper test

module tb_ram_1r1w;

    localparam int SHAPES       = 10;
    localparam int CYCLES       = 6000;
    localparam int WATCHDOG     = CYCLES + 1000;

    logic             clk;
    logic [SHAPES-1:0] done;
    int               errors[SHAPES];
    int               checks[SHAPES];
    int               cycle;

    // Shapes the design asks for, and odd ones for the flop and tiling edges
    tb_ram_checker #(
        .DEPTH   (512),
        .WIDTH   (48),
        .ONE_PORT(1'b0),
        .CYCLES  (CYCLES)
    ) u_shape_512x48 (
        .clk   (clk),
        .done  (done[0]),
        .errors(errors[0]),
        .checks(checks[0])
    );

    tb_ram_checker #(
        .DEPTH   (512),
        .WIDTH   (288),
        .ONE_PORT(1'b0),
        .CYCLES  (CYCLES)
    ) u_shape_512x288 (
        .clk   (clk),
        .done  (done[1]),
        .errors(errors[1]),
        .checks(checks[1])
    );

    tb_ram_checker #(
        .DEPTH   (512),
        .WIDTH   (32),
        .ONE_PORT(1'b0),
        .CYCLES  (CYCLES)
    ) u_shape_512x32 (
        .clk   (clk),
        .done  (done[2]),
        .errors(errors[2]),
        .checks(checks[2])
    );

    tb_ram_checker #(
        .DEPTH   (128),
        .WIDTH   (512),
        .ONE_PORT(1'b0),
        .CYCLES  (CYCLES)
    ) u_shape_128x512 (
        .clk   (clk),
        .done  (done[3]),
        .errors(errors[3]),
        .checks(checks[3])
    );

    tb_ram_checker #(
        .DEPTH   (2048),
        .WIDTH   (32),
        .ONE_PORT(1'b0),
        .CYCLES  (CYCLES)
    ) u_shape_2048x32 (
        .clk   (clk),
        .done  (done[4]),
        .errors(errors[4]),
        .checks(checks[4])
    );

    tb_ram_checker #(
        .DEPTH   (64),
        .WIDTH   (256),
        .ONE_PORT(1'b0),
        .CYCLES  (CYCLES)
    ) u_shape_64x256 (
        .clk   (clk),
        .done  (done[5]),
        .errors(errors[5]),
        .checks(checks[5])
    );

    tb_ram_checker #(
        .DEPTH   (256),
        .WIDTH   (15),
        .ONE_PORT(1'b0),
        .CYCLES  (CYCLES)
    ) u_shape_256x15 (
        .clk   (clk),
        .done  (done[6]),
        .errors(errors[6]),
        .checks(checks[6])
    );

    tb_ram_checker #(
        .DEPTH   (100),
        .WIDTH   (7),
        .ONE_PORT(1'b0),
        .CYCLES  (CYCLES)
    ) u_shape_100x7 (
        .clk   (clk),
        .done  (done[7]),
        .errors(errors[7]),
        .checks(checks[7])
    );

    tb_ram_checker #(
        .DEPTH   (300),
        .WIDTH   (37),
        .ONE_PORT(1'b0),
        .CYCLES  (CYCLES)
    ) u_shape_300x37 (
        .clk   (clk),
        .done  (done[8]),
        .errors(errors[8]),
        .checks(checks[8])
    );

    tb_ram_checker #(
        .DEPTH   (40),
        .WIDTH   (130),
        .ONE_PORT(1'b0),
        .CYCLES  (CYCLES)
    ) u_shape_40x130 (
        .clk   (clk),
        .done  (done[9]),
        .errors(errors[9]),
        .checks(checks[9])
    );

    initial begin
        clk = 1'b0;
        forever #5 clk = ~clk;
    end

    // Report when every shape is done, or stop at the watchdog
    initial begin
        int total_errors;
        int total_checks;
        int least_checks;

        cycle = 0;
        while (done !== {SHAPES{1'b1}} && cycle < WATCHDOG) begin
            @(posedge clk);
            cycle++;
        end
        if (done !== {SHAPES{1'b1}}) begin
            $fatal(1, "watchdog: shapes not done after %0d cycles", cycle);
        end

        total_errors = 0;
        total_checks = 0;
        least_checks = checks[0];
        for (int shape = 0; shape < SHAPES; shape++) begin
            total_errors += errors[shape];
            total_checks += checks[shape];
            if (checks[shape] < least_checks) begin
                least_checks = checks[shape];
            end
        end
        $display("%0d shapes, %0d reads checked, %0d mismatches", SHAPES, total_checks, total_errors);
        if (least_checks < 1000) begin
            $fatal(1, "a shape checked only %0d reads", least_checks);
        end
        if (total_errors != 0) begin
            $fatal(1, "%0d mismatches", total_errors);
        end
        $display("PASS");
        $finish;
    end

endmodule
