// Lane rotator

module srg_ldpc_rot #(
    parameter LANES   = 32,
    parameter LANES_W = 5,
    parameter LANE_W  = 9,
    parameter INVERSE = 0
) (
    input  wire [LANES*LANE_W-1:0] data_in,
    input  wire [     LANES_W-1:0] rot,
    output wire [LANES*LANE_W-1:0] data_out
);

    localparam DATA_W = LANES * LANE_W;

    // Forward: lane p of the output takes lane (p + rot) mod LANES.
    // Inverse: lane p of the output takes lane (p - rot) mod LANES.
    wire [DATA_W-1:0] level[0:LANES_W];

    assign level[0] = data_in;

    genvar stage;
    generate
        for (stage = 0; stage < LANES_W; stage = stage + 1) begin : g_stage
            localparam SHIFT_W = (1 << stage) * LANE_W;

            wire [DATA_W-1:0] moved;

            if (INVERSE != 0) begin : g_left
                assign moved = {
                    level[stage][DATA_W-SHIFT_W-1:0], level[stage][DATA_W-1:DATA_W-SHIFT_W]
                };
            end else begin : g_right
                assign moved = {level[stage][SHIFT_W-1:0], level[stage][DATA_W-1:SHIFT_W]};
            end

            assign level[stage+1] = rot[stage] ? moved : level[stage];
        end
    endgenerate

    assign data_out = level[LANES_W];

endmodule
