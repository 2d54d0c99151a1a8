// Pilot correlator checker

`include "srg_defs.vh"
`include "srg_chk.svh"

module srg_pilot_chk (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        abort,
    input wire                        pilot_valid,
    input wire                        pilot_first,
    input wire                        pilot_last,
    input wire [`SRG_PILOT_SEQ_W-1:0] pilot_seq,
    input wire [                 1:0] pilot_periods,
    input wire [                 1:0] pilot_mode,
    input wire [  `SRG_SLOT_ID_W-1:0] pilot_slot,
    input wire [                15:0] pilot_tag,
    input wire                        est_valid
);

    localparam int SnapshotW = `SRG_PILOT_SEQ_W + 2 + 2 + `SRG_SLOT_ID_W + 16;
    localparam int Prefix = `SRG_PILOT_PREFIX;
    localparam int Period = `SRG_PILOT_PERIOD;

    logic [SnapshotW-1:0] snapshot;

    assign snapshot = {pilot_seq, pilot_periods, pilot_mode, pilot_slot, pilot_tag};

    // Fill the history before comparing with past cycles
    int history = 0;

    always @(posedge clk) begin
        if (history < 2) begin
            history <= history + 1;
        end
    end

    // Publication: exactly two cycles after pilot_last unless an abort in
    // any of the three cycles or a reset in the first two drops it. With
    // reset only in the third cycle either outcome is allowed.
    a_publish :
    assert property (@(posedge clk) (rst_n && !abort && pilot_valid && pilot_last) ##1 (rst_n && !abort) ##1 (rst_n && !abort) |-> est_valid)
    else `SRG_CHK_FAIL("assertion failed")

    a_publish_due :
    assert property (@(posedge clk) (history == 2 && est_valid) |-> (!abort && $past(rst_n && !abort) && $past(rst_n && !abort && pilot_valid && pilot_last, 2)))
    else `SRG_CHK_FAIL("assertion failed")

    a_publish_known :
    assert property (@(posedge clk) rst_n |-> !$isunknown(est_valid))
    else `SRG_CHK_FAIL("assertion failed")

    // Sample qualifiers
    a_first_with_valid :
    assert property (@(posedge clk) rst_n |-> (!pilot_first || pilot_valid))
    else `SRG_CHK_FAIL("assertion failed")

    a_last_with_valid :
    assert property (@(posedge clk) rst_n |-> (!pilot_last || pilot_valid))
    else `SRG_CHK_FAIL("assertion failed")

    a_no_sample_in_abort :
    assert property (@(posedge clk) (rst_n && abort) |-> !pilot_valid)
    else `SRG_CHK_FAIL("assertion failed")

    a_inputs_known :
    assert property (@(posedge clk) rst_n |-> !$isunknown({pilot_valid, abort}))
    else `SRG_CHK_FAIL("assertion failed")

    a_sample_known :
    assert property (@(posedge clk) (rst_n && pilot_valid) |-> !$isunknown({pilot_first, pilot_last, snapshot}))
    else `SRG_CHK_FAIL("assertion failed")

    // Follow each preamble from pilot_first
    //
    // A preamble cut short by tlast has no pilot_last, and the next frame's
    // snapshot may then appear before its pilot_first. So a change of the
    // snapshot is recorded and fails only when a later sample of the same
    // preamble arrives.
    logic                 open_reg;
    logic [SnapshotW-1:0] first_snapshot_reg;
    logic                 changed_reg;
    int                   index_reg;
    int                   length_reg;

    wire                  changed = open_reg && (snapshot != first_snapshot_reg);

    always @(posedge clk) begin
        if (!rst_n || abort) begin
            open_reg <= 1'b0;
        end else if (pilot_valid && pilot_first) begin
            open_reg <= !pilot_last;
        end else if (pilot_valid && pilot_last) begin
            open_reg <= 1'b0;
        end
        if (pilot_valid && pilot_first) begin
            first_snapshot_reg <= snapshot;
            changed_reg        <= 1'b0;
            index_reg          <= 1;
            length_reg         <= Prefix + (Period << pilot_periods);
        end else begin
            changed_reg <= changed_reg || changed;
            if (pilot_valid) begin
                index_reg <= index_reg + 1;
            end
        end
    end

    a_snapshot_stable :
    assert property (@(posedge clk) (rst_n && open_reg && pilot_valid && !pilot_first) |-> !(changed_reg || changed))
    else `SRG_CHK_FAIL("assertion failed")

    a_last_in_preamble :
    assert property (@(posedge clk) (rst_n && pilot_valid && pilot_last && !pilot_first) |-> open_reg)
    else `SRG_CHK_FAIL("assertion failed")

    a_last_at_length :
    assert property (@(posedge clk) (rst_n && open_reg && pilot_valid && !pilot_first) |-> (pilot_last == (index_reg == length_reg - 1)))
    else `SRG_CHK_FAIL("assertion failed")

endmodule
