# the empty-slot run counter is cleared on every alignment and read only while aligned, so
# its reset value is never seen. its only reader is the alignment loss output, whose cone
# is kept, with the in-flight count and the run bit history cut to free inputs. the counter
# stays out of the match points and the gold slot timing is amended into its partition,
# where abc pdr finds the invariant that ties the two counters to the alignment state.

[gold]
read_slang -D SYNTHESIS -I gold gold/gct_pkg.sv gold/gct_const_pkg.sv gold/gct_seq.sv --top gct_seq

[gate]
read_slang -D SYNTHESIS -I rtl rtl/gct_pkg.sv rtl/gct_const_pkg.sv rtl/gct_seq.sv --top gct_seq

[script]
hierarchy -top gct_seq
proc
cd gct_seq
expose -input w:inflight_q w:run_history_q
select -set target w:align_lost_o
delete @target %ci* %n
cd ..
opt_clean

[match gct_seq]
gold-nomatch empty_run_q,empty_run_next,align_lost
gate-nomatch empty_run_q,empty_run_next,align_lost

[collect *]
join *

[partition gct_seq]
amend vote_due,align_hit,event_start,event_start_o,slot_start,slot_start_o
amend pending_q,phase_q,aligned_q,running,timer_on

[strategy pdr]
use sby
engine abc pdr
