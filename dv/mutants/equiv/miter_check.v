// Start and output checks of the reset-value miters
//
// The sources of both copies are read with their own assertions left out, so
// the miter's assumption and assertions sit in this module, which is read on
// its own as formal Verilog. A miter that needs lemmas to close its proof
// asserts them from the cycle after reset on, in the one assertion, so that
// the engine proves the outputs and lemmas together.
module miter_check (
    input same_start,
    input reset,
    input same_outputs,
    input lemmas
);
  always @* begin
    if ($initstate) assume (same_start && reset);
    assert (same_outputs && ($initstate || lemmas));
  end
endmodule
