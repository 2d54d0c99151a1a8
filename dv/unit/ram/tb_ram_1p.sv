// One-port RAM wrapper test

module tb_ram_1p;

    localparam int SHAPES       = 5;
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
        .WIDTH   (256),
        .ONE_PORT(1'b1),
        .CYCLES  (CYCLES)
    ) u_shape_512x256 (
        .clk   (clk),
        .done  (done[0]),
        .errors(errors[0]),
        .checks(checks[0])
    );

    tb_ram_checker #(
        .DEPTH   (128),
        .WIDTH   (768),
        .ONE_PORT(1'b1),
        .CYCLES  (CYCLES)
    ) u_shape_128x768 (
        .clk   (clk),
        .done  (done[1]),
        .errors(errors[1]),
        .checks(checks[1])
    );

    tb_ram_checker #(
        .DEPTH   (256),
        .WIDTH   (15),
        .ONE_PORT(1'b1),
        .CYCLES  (CYCLES)
    ) u_shape_256x15 (
        .clk   (clk),
        .done  (done[2]),
        .errors(errors[2]),
        .checks(checks[2])
    );

    tb_ram_checker #(
        .DEPTH   (40),
        .WIDTH   (9),
        .ONE_PORT(1'b1),
        .CYCLES  (CYCLES)
    ) u_shape_40x9 (
        .clk   (clk),
        .done  (done[3]),
        .errors(errors[3]),
        .checks(checks[3])
    );

    tb_ram_checker #(
        .DEPTH   (700),
        .WIDTH   (20),
        .ONE_PORT(1'b1),
        .CYCLES  (CYCLES)
    ) u_shape_700x20 (
        .clk   (clk),
        .done  (done[4]),
        .errors(errors[4]),
        .checks(checks[4])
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
