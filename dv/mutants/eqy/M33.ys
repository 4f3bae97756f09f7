# M33 scheduler equivalence

# Read the design with the list RAMs cut out. Their inputs become outputs that
# are compared, and their read data an input that both copies share, which
# holds because equal writes and reads give equal data.
read_verilog -lib rtl/lib/pgt_ram_1r1w.v
read_verilog -Irtl/include rtl/gate/pgt_gate_align.v rtl/gate/pgt_gate_engine.v rtl/gate/pgt_gate_list.v rtl/gate/pgt_gate_modulo.v rtl/gate/pgt_gate_reader.v rtl/gate/pgt_gate_sched.v rtl/gate/pgt_gate_time_add.v rtl/gate/pgt_gate_time_diff.v rtl/gate/pgt_gate_wake.v rtl/common/pgt_rr_arbiter.v
hierarchy -top pgt_gate_sched
proc
flatten
memory
opt_clean
async2sync
expose -evert t:pgt_ram_1r1w
rename pgt_gate_sched gold
design -stash gold

# Read the mutant the same way
read_verilog -lib rtl/lib/pgt_ram_1r1w.v
read_verilog -Irtl/include rtl/gate/pgt_gate_align.v build/eqy/M33/gate/rtl/gate/pgt_gate_engine.v rtl/gate/pgt_gate_list.v rtl/gate/pgt_gate_modulo.v rtl/gate/pgt_gate_reader.v rtl/gate/pgt_gate_sched.v rtl/gate/pgt_gate_time_add.v rtl/gate/pgt_gate_time_diff.v rtl/gate/pgt_gate_wake.v rtl/common/pgt_rr_arbiter.v
hierarchy -top pgt_gate_sched
proc
flatten
memory
opt_clean
async2sync
expose -evert t:pgt_ram_1r1w
rename pgt_gate_sched gate
design -stash gate

# Match every register and output by name except event_valid and the scan
# adder tags that carry it (M33.blacklist), and prove the rest
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist dv/mutants/eqy/M33.blacklist gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_status

# Prove the scan result by induction over the tags and the valid bits that go
# with them, which the scan starts low after every reset
cd equiv
select -set scan w:scan_tag w:scan_sum_valid %u w:u_event_add.*valid* %u w:scan_feed %u w:scan_phase %u %ci1:+$equiv[Y] t:$equiv %i
select -set cone @scan %ci*:-$equiv[Y]
select -list @scan
equiv_induct -seq 8 @scan @cone
cd ..
equiv_status -assert
