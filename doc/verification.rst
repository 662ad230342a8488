Reference model
===============

The reference model (``dv/model/gct_model_pkg.sv``) computes the expected result
of one slot from what the link ports carried during that slot, the constants bank
of the event and the state carried between events, which is the event number and
the arbiter pointer and credit. Every rule of the interface specification is
applied in closed form, from the tag vote and the link checks through routing,
seeding, the grant sequence, matching, admission, the Kalman fit, duplicate
removal and ranking to the header and track words and the readout record. The
model never follows the pipeline of the block, so its results do not depend on
cycle timing. The stored stubs, seeds, candidates and fitted tracks of the event
are returned with the words and the counter increments, so a unit test can check
a single step.

The model has no notion of time. The testbench finds the alignment cycle, calls
the model once per slot, swaps the banks at the slot where a swap takes effect,
and keeps the registers, the counters and the readout FIFO. Page drops under
backpressure are applied by the testbench scoreboard, which removes the words of
a dropped event and sets the page drop bit of its readout record.
