# Gate scheduler event path

# Flatten the scheduler read before this script
hierarchy -top pgt_gate_sched
proc
flatten
opt_clean

# Check that the engine flags reach only the outputs to the wake comparator, and no cut wire
select -set flag w:g_engine[*].u_engine.event_ahead
select -set reach @flag %co*
select -set cut w:g_engine[*].u_engine.trio_times w:now_q %u
select -set cut @cut w:sample_times w:gsc_commit_pending %u %u
select -assert-count 8 @flag
select -assert-count 11 @cut
select -assert-none @reach @cut %i
select -assert-count 3 @reach o:* %i
select -assert-none @reach o:* %i o:gsc_next_valid o:gsc_next_event o:gsc_far_toggle %u %u %d

# Keep only the outputs to the wake comparator, and turn the cut wires into inputs
delete -port o:* o:gsc_next_valid o:gsc_next_event o:gsc_far_toggle %u %u %d
cd pgt_gate_sched
rename g_engine[0].u_engine.trio_times trio_0
rename g_engine[1].u_engine.trio_times trio_1
rename g_engine[2].u_engine.trio_times trio_2
rename g_engine[3].u_engine.trio_times trio_3
rename g_engine[4].u_engine.trio_times trio_4
rename g_engine[5].u_engine.trio_times trio_5
rename g_engine[6].u_engine.trio_times trio_6
rename g_engine[7].u_engine.trio_times trio_7
cd ..
expose -input w:trio_* w:now_q w:sample_times w:gsc_commit_pending
opt_clean
