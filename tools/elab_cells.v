// library cells that the RTL instantiates, as ports only, for the chip lint
module ICGx1_ASAP7_75t_R (
    input  CLK,
    input  ENA,
    input  SE,
    output GCLK
);
endmodule
