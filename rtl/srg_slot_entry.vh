// Slot entry of a slot id

// Slot ids and queue pointers are two bits over three entries. Bit 1 alone
// selects entry 2, so the unused code 3 reads entry 2 and no read passes the
// end of an array. Every read indexed by such an id goes through this
// function. The file is included inside each module body and has no include
// guard, because each module needs its own copy of the function.
function [`SRG_SLOT_ID_W-1:0] slot_entry;
    input [`SRG_SLOT_ID_W-1:0] id;
    begin
        slot_entry = id[1] ? 2'd2 : {1'b0, id[0]};
    end
endfunction
