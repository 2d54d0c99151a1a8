// Slot position modulo three

function [1:0] wrap3;
    input [3:0] value;
    begin
        wrap3 = value % 4'd3;
    end
endfunction
