// Branch metric unit

`include "srg_defs.vh"
`include "srg_eq_tags.vh"

module srg_bmu (
    input wire clk,
    input wire rst_n,

    input  wire                    table_start,
    output wire                    table_done,
    input  wire                    psk8,
    input  wire [`SRG_SCALE_W-1:0] sigma,
    input  wire [ `SRG_TAPS_W-1:0] taps,

    input wire [`SRG_EQ_STREAMS*`SRG_EQ_SAMPLE_W-1:0] s_sample,
    input wire [  `SRG_EQ_STREAMS*`SRG_EQ_PRIOR_W-1:0] s_prior,
    input wire [   `SRG_EQ_STREAMS*`SRG_EQ_TAG_W-1:0] s_tag,

    output wire [  `SRG_EQ_STREAMS*`SRG_EQ_TAG_W-1:0] m_tag,
    output wire [`SRG_EQ_STREAMS*`SRG_EQ_GAMMA_W-1:0] m_gamma
);

    localparam TAPS = `SRG_TAPS;
    localparam TAP_W = `SRG_TAP_W;
    localparam ROT_W = `SRG_ROT_TAP_W;
    localparam PSK8_TAPS = `SRG_PSK8_MEM + 1;
    localparam ROTATED_W = 2 * PSK8_TAPS * ROT_W;
    localparam SCALED_W = `SRG_EQ_SCALED_W + 1;
    localparam ODD_W = 2 * PSK8_TAPS * SCALED_W;
    localparam ENERGY_W = `SRG_EQ_ENERGY_W;
    localparam CLASSES = `SRG_EQ_CLASSES;
    localparam CLASS_W = 2 * `SRG_ISI_MEM;
    localparam STREAMS = `SRG_EQ_STREAMS;
    localparam SUM_W = TAP_W + 4;
    localparam TURN_W = TAP_W + `SRG_ROT_FRAC + 1;
    localparam MAGNITUDE_W = 2 * SUM_W - 2;
    localparam SCALED_MAG_W = MAGNITUDE_W + `SRG_SCALE_W;
    localparam PRIOR_W = `SRG_EQ_PRIOR_W;
    localparam TAG_W = `SRG_EQ_TAG_W;
    localparam GAMMA_W = `SRG_EQ_GAMMA_W;

    genvar k;
    genvar s;

    // Capture the scale and the taps of the pass
    reg [`SRG_SCALE_W-1:0] sigma_reg;
    reg [2*TAPS*TAP_W-1:0] taps_reg;

    always @(posedge clk) begin
        if (table_start) begin
            sigma_reg <= sigma;
            taps_reg  <= taps[2*TAPS*TAP_W-1:0];
        end
    end

    // Turn taps 0 to L-1 by pi/8 both ways
    reg  [ROTATED_W-1:0] rot_even_reg;
    reg  [ROTATED_W-1:0] rot_odd_reg;
    wire [ROTATED_W-1:0] rot_even_next;
    wire [ROTATED_W-1:0] rot_odd_next;

    generate
        for (k = 0; k < PSK8_TAPS; k = k + 1) begin : g_rotate
            wire signed [ TAP_W-1:0] h_i;
            wire signed [ TAP_W-1:0] h_q;
            wire signed [TURN_W-1:0] wide_i;
            wire signed [TURN_W-1:0] wide_q;
            wire signed [TURN_W-1:0] cos_i;
            wire signed [TURN_W-1:0] cos_q;
            wire signed [TURN_W-1:0] sin_i;
            wire signed [TURN_W-1:0] sin_q;
            wire signed [TURN_W-1:0] even_i;
            wire signed [TURN_W-1:0] even_q;
            wire signed [TURN_W-1:0] odd_i;
            wire signed [TURN_W-1:0] odd_q;
            wire signed [TURN_W-1:0] half;

            assign h_i = taps[2*k*TAP_W+:TAP_W];
            assign h_q = taps[(2*k+1)*TAP_W+:TAP_W];
            assign wide_i = {{(TURN_W - TAP_W) {h_i[TAP_W-1]}}, h_i};
            assign wide_q = {{(TURN_W - TAP_W) {h_q[TAP_W-1]}}, h_q};
            assign half = {{(TURN_W - `SRG_ROT_FRAC) {1'b0}}, 1'b1, {(`SRG_ROT_FRAC - 1) {1'b0}}};

            // Multiply by 237 = 256 - 16 - 2 - 1 and by 98 = 64 + 32 + 2
            assign cos_i = (wide_i <<< 8) - (wide_i <<< 4) - (wide_i <<< 1) - wide_i;
            assign cos_q = (wide_q <<< 8) - (wide_q <<< 4) - (wide_q <<< 1) - wide_q;
            assign sin_i = (wide_i <<< 6) + (wide_i <<< 5) + (wide_i <<< 1);
            assign sin_q = (wide_q <<< 6) + (wide_q <<< 5) + (wide_q <<< 1);

            assign even_i = cos_i + sin_q + half;
            assign even_q = cos_q - sin_i + half;
            assign odd_i = cos_i - sin_q + half;
            assign odd_q = cos_q + sin_i + half;

            assign rot_even_next[2*k*ROT_W+:ROT_W] = even_i[`SRG_ROT_FRAC+:ROT_W];
            assign rot_even_next[(2*k+1)*ROT_W+:ROT_W] = even_q[`SRG_ROT_FRAC+:ROT_W];
            assign rot_odd_next[2*k*ROT_W+:ROT_W] = odd_i[`SRG_ROT_FRAC+:ROT_W];
            assign rot_odd_next[(2*k+1)*ROT_W+:ROT_W] = odd_q[`SRG_ROT_FRAC+:ROT_W];
        end
    endgenerate

    always @(posedge clk) begin
        if (table_start) begin
            rot_even_reg <= rot_even_next;
            rot_odd_reg  <= rot_odd_next;
        end
    end

    // Step through the energy classes
    reg                run_reg;
    reg  [CLASS_W-1:0] class_reg;
    wire               run_next;
    wire [CLASS_W-1:0] class_next;
    wire               class_last;

    assign class_last = (class_reg == CLASSES - 1);
    assign run_next   = table_start || (run_reg && !class_last);
    assign class_next = table_start ? {CLASS_W{1'b0}} : (run_reg ? class_reg + 1'b1 : class_reg);

    always @(posedge clk) begin
        if (!rst_n) begin
            run_reg   <= 1'b0;
            class_reg <= {CLASS_W{1'b0}};
        end else begin
            run_reg   <= run_next;
            class_reg <= class_next;
        end
    end

    // Scale the taps, the even rotation in the first cycle and the odd one in the second
    reg  [2*TAPS*SCALED_W-1:0] scaled_taps_reg;
    reg  [          ODD_W-1:0] scaled_odd_reg;
    wire [2*TAPS*SCALED_W-1:0] scaled_taps_next;
    wire                       scale_load;
    wire                       scale_odd_load;

    generate
        for (k = 0; k < 2 * TAPS; k = k + 1) begin : g_scale
            wire signed [   TAP_W-1:0] tap;
            wire signed [   ROT_W-1:0] tap_wide;
            wire signed [   ROT_W-1:0] operand;
            wire signed [SCALED_W-1:0] scaled;

            assign tap      = taps_reg[k*TAP_W+:TAP_W];
            assign tap_wide = {{(ROT_W - TAP_W) {tap[TAP_W-1]}}, tap};

            if (k < 2 * PSK8_TAPS) begin : g_rotated
                wire [ROT_W-1:0] even;
                wire [ROT_W-1:0] odd;

                assign even    = rot_even_reg[k*ROT_W+:ROT_W];
                assign odd     = rot_odd_reg[k*ROT_W+:ROT_W];
                assign operand = scale_load ? (psk8 ? even : tap_wide) : odd;
            end else begin : g_plain
                assign operand = tap_wide;
            end

            assign scaled = $signed({1'b0, sigma_reg}) * operand;

            assign scaled_taps_next[k*SCALED_W+:SCALED_W] = scaled;
        end
    endgenerate

    assign scale_load     = run_reg && (class_reg == {CLASS_W{1'b0}});
    assign scale_odd_load = run_reg && (class_reg == {{(CLASS_W - 1) {1'b0}}, 1'b1});

    always @(posedge clk) begin
        if (scale_load) begin
            scaled_taps_reg <= scaled_taps_next;
        end
        if (scale_odd_load) begin
            scaled_odd_reg <= scaled_taps_next[ODD_W-1:0];
        end
    end

    // Sum the taps for u_0 = 0 and u_k from the class
    wire [     SUM_W-1:0] sum_i_next;
    wire [     SUM_W-1:0] sum_q_next;
    wire [TAPS*SUM_W-1:0] part_i;
    wire [TAPS*SUM_W-1:0] part_q;

    generate
        for (k = 0; k < TAPS; k = k + 1) begin : g_part
            wire signed [ROT_W-1:0] h_i;
            wire signed [ROT_W-1:0] h_q;
            wire signed [ROT_W-1:0] plain_i;
            wire signed [ROT_W-1:0] plain_q;
            wire        [      1:0] symbol;
            wire        [      1:0] plain_symbol;
            wire signed [SUM_W-1:0] x_h_i;
            wire signed [SUM_W-1:0] x_h_q;
            wire signed [SUM_W-1:0] x_i_h_i;
            wire signed [SUM_W-1:0] x_q_h_q;
            wire signed [SUM_W-1:0] x_q_h_i;
            wire signed [SUM_W-1:0] x_i_h_q;

            assign plain_i = {
                {(ROT_W - TAP_W) {taps_reg[(2*k+1)*TAP_W-1]}}, taps_reg[2*k*TAP_W+:TAP_W]
            };
            assign plain_q = {
                {(ROT_W - TAP_W) {taps_reg[(2*k+2)*TAP_W-1]}}, taps_reg[(2*k+1)*TAP_W+:TAP_W]
            };

            if (k == 0) begin : g_first
                assign plain_symbol = 2'd0;
            end else begin : g_later
                assign plain_symbol = class_reg[2*(k-1)+:2];
            end

            // Take the rotated tap of the offset's parity and the QPSK point of its upper bits
            if (k < PSK8_TAPS) begin : g_psk8
                wire [      2:0] offset;
                wire [ROT_W-1:0] rotated_i;
                wire [ROT_W-1:0] rotated_q;

                if (k == 0) begin : g_newest
                    assign offset = 3'd0;
                end else begin : g_older
                    assign offset = class_reg[3*(k-1)+:3];
                end

                assign rotated_i = offset[0] ? rot_odd_reg[2*k*ROT_W+:ROT_W] : rot_even_reg[2*k*ROT_W+:ROT_W];
                assign rotated_q = offset[0] ? rot_odd_reg[(2*k+1)*ROT_W+:ROT_W] : rot_even_reg[(2*k+1)*ROT_W+:ROT_W];
                assign h_i = psk8 ? rotated_i : plain_i;
                assign h_q = psk8 ? rotated_q : plain_q;
                assign symbol = psk8 ? {offset[2], offset[2] ^ offset[1]} : plain_symbol;
            end else begin : g_qpsk
                assign h_i = psk8 ? {ROT_W{1'b0}} : plain_i;
                assign h_q = psk8 ? {ROT_W{1'b0}} : plain_q;
                assign symbol = plain_symbol;
            end

            assign x_h_i = {{(SUM_W - ROT_W) {h_i[ROT_W-1]}}, h_i};
            assign x_h_q = {{(SUM_W - ROT_W) {h_q[ROT_W-1]}}, h_q};
            assign x_i_h_i = symbol[0] ? -x_h_i : x_h_i;
            assign x_q_h_q = symbol[1] ? -x_h_q : x_h_q;
            assign x_q_h_i = symbol[1] ? -x_h_i : x_h_i;
            assign x_i_h_q = symbol[0] ? -x_h_q : x_h_q;

            assign part_i[k*SUM_W+:SUM_W] = x_i_h_i - x_q_h_q;
            assign part_q[k*SUM_W+:SUM_W] = x_q_h_i + x_i_h_q;
        end

        if (TAPS == 4) begin : g_sum4
            assign sum_i_next = part_i[0 +: SUM_W] + part_i[SUM_W +: SUM_W]
                              + part_i[2*SUM_W +: SUM_W] + part_i[3*SUM_W +: SUM_W];
            assign sum_q_next = part_q[0 +: SUM_W] + part_q[SUM_W +: SUM_W]
                              + part_q[2*SUM_W +: SUM_W] + part_q[3*SUM_W +: SUM_W];
        end else begin : g_sum3
            assign sum_i_next = part_i[0+:SUM_W] + part_i[SUM_W+:SUM_W] + part_i[2*SUM_W+:SUM_W];
            assign sum_q_next = part_q[0+:SUM_W] + part_q[SUM_W+:SUM_W] + part_q[2*SUM_W+:SUM_W];
        end
    endgenerate

    reg               sum_valid_reg;
    reg [CLASS_W-1:0] sum_class_reg;
    reg [  SUM_W-1:0] sum_i_reg;
    reg [  SUM_W-1:0] sum_q_reg;

    always @(posedge clk) begin
        sum_class_reg <= class_reg;
        sum_i_reg     <= sum_i_next;
        sum_q_reg     <= sum_q_next;
    end

    // Square the sums
    reg                           mag_valid_reg;
    reg         [    CLASS_W-1:0] mag_class_reg;
    reg         [MAGNITUDE_W-1:0] mag_reg;
    wire signed [      SUM_W-1:0] sum_i;
    wire signed [      SUM_W-1:0] sum_q;
    wire        [MAGNITUDE_W-1:0] square_i;
    wire        [MAGNITUDE_W-1:0] square_q;

    assign sum_i    = sum_i_reg;
    assign sum_q    = sum_q_reg;
    assign square_i = sum_i * sum_i;
    assign square_q = sum_q * sum_q;

    always @(posedge clk) begin
        mag_class_reg <= sum_class_reg;
        mag_reg       <= square_i + square_q;
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            sum_valid_reg <= 1'b0;
            mag_valid_reg <= 1'b0;
        end else begin
            sum_valid_reg <= run_reg && !table_start;
            mag_valid_reg <= sum_valid_reg && !table_start;
        end
    end

    // Scale and store the energy
    reg  [CLASSES*ENERGY_W-1:0] energy_reg;
    wire [    SCALED_MAG_W-1:0] scaled_mag;

    assign scaled_mag = mag_reg * sigma_reg;

    generate
        for (k = 0; k < CLASSES; k = k + 1) begin : g_energy
            always @(posedge clk) begin
                if (mag_valid_reg && mag_class_reg == k) begin
                    energy_reg[k*ENERGY_W+:ENERGY_W] <= scaled_mag[`SRG_ENERGY_SHIFT+:ENERGY_W];
                end
            end
        end
    endgenerate

    assign table_done = mag_valid_reg && (mag_class_reg == CLASSES - 1);

    // Four metric pipelines, forward on even streams and backward on odd ones
    generate
        for (s = 0; s < STREAMS; s = s + 1) begin : g_pipe
            srg_bmu_pipe #(
                .BACKWARD(s % 2)
            ) u_pipe (
                .clk        (clk),
                .rst_n      (rst_n),
                .psk8       (psk8),
                .sigma      (sigma_reg),
                .scaled_taps(scaled_taps_reg),
                .scaled_odd (scaled_odd_reg),
                .energy     (energy_reg),
                .s_sample   (s_sample[s*`SRG_EQ_SAMPLE_W+:`SRG_EQ_SAMPLE_W]),
                .s_prior    (s_prior[s*PRIOR_W+:PRIOR_W]),
                .s_tag      (s_tag[s*TAG_W+:TAG_W]),
                .m_tag      (m_tag[s*TAG_W+:TAG_W]),
                .m_gamma    (m_gamma[s*GAMMA_W+:GAMMA_W])
            );
        end
    endgenerate

endmodule
