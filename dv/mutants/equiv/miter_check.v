// Start and output checks of the reset-value miters
//
// The sources of both copies are read with their own assertions left out, so
// the miter's assumption and assertion sit in this module, which is read on
// its own as formal Verilog.
module miter_check (
    input same_start,
    input reset,
    input same_outputs
);
  always @* begin
    if ($initstate) assume (same_start && reset);
    assert (same_outputs);
  end
endmodule
