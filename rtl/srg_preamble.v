// Pilot preamble of the head frame

`include "srg_defs.vh"

module srg_preamble (
    input wire clk,
    input wire rst_n,
    input wire abort,

    input  wire                        head_take,
    input  wire                        head_end,
    input  wire [                15:0] head_data,
    input  wire [  `SRG_SLOT_ID_W-1:0] head_slot,
    input  wire [ `SRG_EST_CTRL_W-1:0] head_ctrl,
    input  wire [`SRG_PILOT_SEQ_W-1:0] head_seq,
    input  wire [                15:0] head_tag,
    output wire                        head_pilot,

    input  wire                      est_valid,
    output wire                      hold_valid,
    output wire [`SRG_SLOT_ID_W-1:0] hold_slot,

    output wire                        pilot_valid,
    output wire                        pilot_first,
    output wire                        pilot_last,
    output wire [                15:0] pilot_data,
    output wire [`SRG_PILOT_SEQ_W-1:0] pilot_seq,
    output wire [                 1:0] pilot_periods,
    output wire [                 1:0] pilot_mode,
    output wire [  `SRG_SLOT_ID_W-1:0] pilot_slot,
    output wire [                15:0] pilot_tag
);

    localparam SLOT_W = `SRG_SLOT_ID_W;
    localparam COUNT_W = `SRG_PILOT_LEN_W;

    // Last pilot sample, P - 1 = 7 + 16 M
    wire [        1:0] mode;
    wire [        1:0] periods;
    reg  [COUNT_W-1:0] count_last;

    assign mode    = head_ctrl[`SRG_EST_MODE];
    assign periods = head_ctrl[`SRG_EST_PERIODS];

    always @(*) begin
        case (periods)
            2'd0:    count_last = `SRG_PILOT_PREFIX - 1 + `SRG_PILOT_PERIOD;
            2'd1:    count_last = `SRG_PILOT_PREFIX - 1 + 2 * `SRG_PILOT_PERIOD;
            2'd2:    count_last = `SRG_PILOT_PREFIX - 1 + 4 * `SRG_PILOT_PERIOD;
            default: count_last = `SRG_PILOT_PREFIX - 1 + 8 * `SRG_PILOT_PERIOD;
        endcase
    end

    // Position in the preamble
    reg  [COUNT_W-1:0] count_reg;
    reg  [COUNT_W-1:0] count_next;
    reg                done_reg;
    reg                done_next;
    wire               take_pilot;
    wire               take_last;

    assign head_pilot = (mode != `SRG_EST_OFF) & ~done_reg;
    assign take_pilot = head_take & head_pilot;
    assign take_last  = take_pilot & (count_reg == count_last);

    always @(*) begin
        count_next = count_reg;
        done_next  = done_reg;

        // Count a pilot sample, and leave the preamble after the last
        if (take_pilot) begin
            count_next = count_reg + 1'b1;
        end
        if (take_last) begin
            count_next = {COUNT_W{1'b0}};
            done_next  = 1'b1;
        end

        // Start over at the end of the frame
        if (head_end | abort) begin
            count_next = {COUNT_W{1'b0}};
            done_next  = 1'b0;
        end
    end

    // Estimate owed to the frame whose last pilot sample was taken
    reg              hold_reg;
    reg              hold_next;
    reg [SLOT_W-1:0] hold_slot_reg;
    reg [SLOT_W-1:0] hold_slot_next;

    always @(*) begin
        hold_next      = hold_reg;
        hold_slot_next = hold_slot_reg;

        // Drop it once written, or with the estimate on an abort
        if (est_valid | abort) begin
            hold_next = 1'b0;
        end

        // Owe one from the last pilot sample
        if (take_last) begin
            hold_next      = 1'b1;
            hold_slot_next = head_slot;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            count_reg <= {COUNT_W{1'b0}};
            done_reg  <= 1'b0;
            hold_reg  <= 1'b0;
        end else begin
            count_reg <= count_next;
            done_reg  <= done_next;
            hold_reg  <= hold_next;
        end
    end

    always @(posedge clk) begin
        hold_slot_reg <= hold_slot_next;
    end

    assign hold_valid    = hold_reg;
    assign hold_slot     = hold_slot_reg;

    // Pilot samples and the head frame snapshot
    assign pilot_valid   = take_pilot;
    assign pilot_first   = take_pilot & (count_reg == {COUNT_W{1'b0}});
    assign pilot_last    = take_last;
    assign pilot_data    = head_data;
    assign pilot_seq     = head_seq;
    assign pilot_periods = periods;
    assign pilot_mode    = mode;
    assign pilot_slot    = head_slot;
    assign pilot_tag     = head_tag;

endmodule
