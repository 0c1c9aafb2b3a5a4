// Clock gate stand-in for formal runs, which clock every unit with the free-running clock.
module ldm_clk_gate (
    input  wire clk,
    input  wire en,
    input  wire test_en,
    output wire gclk
);

  wire unused_enables = &{1'b0, en, test_en};

  assign gclk = clk;

endmodule
