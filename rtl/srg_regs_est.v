// Estimation registers

`include "srg_defs.vh"

module srg_regs_est #(
    parameter COUNT_W = 32
) (
    input wire clk,
    input wire rst_n,

    input  wire [`SRG_APB_ADDR_W-1:0] addr_word,
    input  wire [               31:0] write_data,
    input  wire                       write_done,
    input  wire [                3:0] isi_valid,
    output wire                       hit,
    output wire                       hit_read_only,
    output wire                       write_refused,
    output wire [               31:0] read_data,

    output wire [4*`SRG_EST_CTRL_W-1:0] isi_est_flat,
    output wire [ `SRG_PILOT_SEQ_W-1:0] pilot_seq_cfg,

    input wire                    est_valid,
    input wire [`SRG_TAPS*16-1:0] est_taps,
    input wire [`SRG_EXTRA_W-1:0] est_extra,
    input wire                    est_sat,
    input wire [            15:0] est_tag
);

    localparam PROFILES = 4;
    localparam ADDR_W = `SRG_APB_ADDR_W;
    localparam CTRL_W = `SRG_EST_CTRL_W;
    localparam SEQ_W = `SRG_PILOT_SEQ_W;
    localparam MAIN_W = `SRG_TAPS * 16;
    localparam TAPS_W = `SRG_TAPS_W;
    localparam EXTRA_W = `SRG_EXTRA_W;
    localparam TAG_W = 16;
    localparam [ADDR_W-1:0] ISI_EST_MASK = 13'h1ff0;
    localparam [ADDR_W-1:0] PAIR_MASK = 13'h1ff8;
    localparam [COUNT_W-1:0] COUNT_ONE = 1;

    // Address decode
    wire       hit_isi_est;
    wire       hit_pilot_seq;
    wire       hit_est_taps;
    wire       hit_est_extra;
    wire       hit_est_info;
    wire       hit_est_count;
    wire [1:0] est_sel;
    wire       pair_high;

    assign hit_isi_est   = ((addr_word & ISI_EST_MASK) == `SRG_REG_ISI_EST);
    assign hit_pilot_seq = (addr_word == `SRG_REG_PILOT_SEQ);
    assign hit_est_taps  = ((addr_word & PAIR_MASK) == `SRG_REG_EST_TAPS);
    assign hit_est_extra = ((addr_word & PAIR_MASK) == `SRG_REG_EST_EXTRA);
    assign hit_est_info  = (addr_word == `SRG_REG_EST_INFO);
    assign hit_est_count = (addr_word == `SRG_REG_EST_COUNT);
    assign est_sel       = addr_word[3:2];
    assign pair_high     = addr_word[2];

    assign hit_read_only = hit_est_taps | hit_est_extra | hit_est_info | hit_est_count;
    assign hit           = hit_read_only | hit_isi_est | hit_pilot_seq;
    assign write_refused = hit_isi_est & isi_valid[est_sel];

    // Estimation controls and pilot sequence
    reg [CTRL_W-1:0] isi_est_reg[0:PROFILES-1];
    reg [SEQ_W-1:0] pilot_seq_reg;

    integer prof_index;

    always @(posedge clk) begin
        if (!rst_n) begin
            for (prof_index = 0; prof_index < PROFILES; prof_index = prof_index + 1) begin
                isi_est_reg[prof_index] <= {CTRL_W{1'b0}};
            end
            pilot_seq_reg <= `SRG_PILOT_SEQ_RESET;
        end else begin
            if (write_done & hit_isi_est) begin
                isi_est_reg[est_sel][`SRG_EST_MODE]    <= write_data[`SRG_ISI_EST_MODE];
                isi_est_reg[est_sel][`SRG_EST_PERIODS] <= write_data[`SRG_ISI_EST_PERIODS];
                isi_est_reg[est_sel][`SRG_EST_MOD]     <= write_data[`SRG_ISI_EST_MOD];
            end
            if (write_done & hit_pilot_seq) begin
                pilot_seq_reg <= write_data;
            end
        end
    end

    genvar prof;
    generate
        for (prof = 0; prof < PROFILES; prof = prof + 1) begin : g_prof
            assign isi_est_flat[prof*CTRL_W+:CTRL_W] = isi_est_reg[prof];
        end
    endgenerate

    assign pilot_seq_cfg = pilot_seq_reg;

    // Published estimate, all loaded at one edge
    reg [ MAIN_W-1:0] est_taps_reg;
    reg [EXTRA_W-1:0] est_extra_reg;
    reg               est_sat_reg;
    reg [  TAG_W-1:0] est_tag_reg;
    reg [COUNT_W-1:0] est_count_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            est_taps_reg  <= {MAIN_W{1'b0}};
            est_extra_reg <= {EXTRA_W{1'b0}};
            est_sat_reg   <= 1'b0;
            est_tag_reg   <= {TAG_W{1'b0}};
            est_count_reg <= {COUNT_W{1'b0}};
        end else if (est_valid) begin
            est_taps_reg  <= est_taps;
            est_extra_reg <= est_extra;
            est_sat_reg   <= est_sat;
            est_tag_reg   <= est_tag;
            est_count_reg <= est_count_reg + COUNT_ONE;
        end
    end

    // Widen the taps to the register pair
    //
    // The reduced build has no tap 3, so its field reads zero.
    wire [TAPS_W-1:0] taps_wide;

    generate
        if (MAIN_W < TAPS_W) begin : g_pad
            assign taps_wide = {{(TAPS_W - MAIN_W) {1'b0}}, est_taps_reg};
        end else begin : g_full
            assign taps_wide = est_taps_reg;
        end
    endgenerate

    // Select the read data
    reg [31:0] read_word;

    always @(*) begin
        read_word = 32'd0;
        if (hit_isi_est) begin
            read_word[`SRG_ISI_EST_MODE]    = isi_est_reg[est_sel][`SRG_EST_MODE];
            read_word[`SRG_ISI_EST_PERIODS] = isi_est_reg[est_sel][`SRG_EST_PERIODS];
            read_word[`SRG_ISI_EST_MOD]     = isi_est_reg[est_sel][`SRG_EST_MOD];
        end
        if (hit_pilot_seq) begin
            read_word = pilot_seq_reg;
        end
        if (hit_est_taps) begin
            read_word = pair_high ? taps_wide[TAPS_W-1:32] : taps_wide[31:0];
        end
        if (hit_est_extra) begin
            read_word = pair_high ? est_extra_reg[EXTRA_W-1:32] : est_extra_reg[31:0];
        end
        if (hit_est_info) begin
            read_word[`SRG_EST_INFO_TAG] = est_tag_reg;
            read_word[`SRG_EST_INFO_SAT] = est_sat_reg;
        end
        if (hit_est_count) begin
            read_word[COUNT_W-1:0] = est_count_reg;
        end
    end

    assign read_data = read_word;

endmodule
