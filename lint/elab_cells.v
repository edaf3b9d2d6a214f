// ports of the ASAP7 cells that the RTL places by name, for the elaboration check
module ICGx1_ASAP7_75t_R (
    input  wire CLK,
    input  wire ENA,
    input  wire SE,
    output wire GCLK
);
endmodule
