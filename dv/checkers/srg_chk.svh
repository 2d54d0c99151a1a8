// Srirangam-FTN checker failure action

`ifndef SRG_CHK_SVH
`define SRG_CHK_SVH

// Count a failed assertion in srg_chk_pkg and report its message
//
// MESSAGE is one string, so a message with values is given as $sformatf(...).
// The testbenches fail their verdict on a nonzero count, because Verilator
// runs them past their errors.
`define SRG_CHK_FAIL(MESSAGE) \
    begin \
        srg_chk_pkg::failures++; \
        $error("%s", MESSAGE); \
    end

`endif
