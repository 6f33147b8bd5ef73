# Ring ordering and job accounting of ev_csr at its ports
#
# pdr_* tasks prove one property each without a bound. bmc_* tasks check every
# property to the stated depth, cover_* tasks show that the scenarios are reached
# within it (cover_q2_r4 only that a job is dispatched beside a record, which needs a
# completion ring of four slots), and quick_q2_r2 and quick_q2_r2_reset1 (reset held for
# one cycle only) are the short runs that make test includes. Some tasks keep lemma_*
# assertions on ev_csr's own state beside their property, because pdr did not close the
# property alone within the task limit: abort_owner the abort lemmas, dispatch_entry the
# abort and entry lemmas, and record_owner, dispatch_enabled, fetch_enabled and
# abort_forward all of them. bmc_q2_r2_abort_owner and bmc_q2_r2_dispatch_entry check
# the two properties alone to depth 46, where cover_q2_r2 reaches its last cover; they
# are not in make formal. bmc_q2_r4_ci is bmc_q2_r4 at 36 cycles, where cover_q2_r4
# reaches its cover, and runs in make formal-ci in its place. The rewind tasks let the
# host write Q_TAIL back to the head. pdr_q1_r2_dispatch_queued and
# pdr_q2_r2_dispatch_queued prove the property with its lemmas in one assertion, for one
# and two active queues. bmc_q2_r2_rewind checks every property without the lemmas to 32
# cycles, and bmc_q2_r2_rewind_ci to 28 in make formal-ci.
[tasks]
pdr_q2_r2_record_order q2 r2 pdr record_order
pdr_q2_r2_record_single q2 r2 pdr record_single
pdr_q2_r2_dispatch_entry q2 r2 pdr dispatch_entry
pdr_q2_r2_dispatch_single q2 r2 pdr dispatch_single
pdr_q2_r2_record_owner q2 r2 pdr record_owner
pdr_q2_r2_record_due q2 r2 pdr record_due
pdr_q2_r2_end_taken q2 r2 pdr end_taken
pdr_q2_r2_fetch_single q2 r2 pdr fetch_single
pdr_q2_r2_dispatch_slot q2 r2 pdr dispatch_slot
pdr_q2_r2_record_slot q2 r2 pdr record_slot
pdr_q2_r2_dispatch_enabled q2 r2 pdr dispatch_enabled
pdr_q2_r2_fetch_enabled q2 r2 pdr fetch_enabled
pdr_q2_r2_ack_clean q2 r2 pdr ack_clean
pdr_q2_r2_ack_expected q2 r2 pdr ack_expected
pdr_q2_r2_abort_forward q2 r2 pdr abort_forward
pdr_q2_r2_abort_owner q2 r2 pdr abort_owner
pdr_q2_r2_abort_held q2 r2 pdr abort_held
pdr_q2_r2_fetch_stable q2 r2 pdr fetch_stable
pdr_q2_r2_job_stable q2 r2 pdr job_stable
pdr_q2_r2_cpl_stable q2 r2 pdr cpl_stable
pdr_q3_r2_record_order q3 r2 pdr record_order
pdr_q3_r2_record_single q3 r2 pdr record_single
pdr_q3_r2_dispatch_entry q3 r2 pdr dispatch_entry
pdr_q3_r2_dispatch_single q3 r2 pdr dispatch_single
pdr_q3_r2_record_owner q3 r2 pdr record_owner
pdr_q3_r2_record_due q3 r2 pdr record_due
pdr_q3_r2_end_taken q3 r2 pdr end_taken
pdr_q3_r2_fetch_single q3 r2 pdr fetch_single
pdr_q3_r2_dispatch_slot q3 r2 pdr dispatch_slot
pdr_q3_r2_record_slot q3 r2 pdr record_slot
pdr_q3_r2_dispatch_enabled q3 r2 pdr dispatch_enabled
pdr_q3_r2_fetch_enabled q3 r2 pdr fetch_enabled
pdr_q3_r2_ack_clean q3 r2 pdr ack_clean
pdr_q3_r2_ack_expected q3 r2 pdr ack_expected
pdr_q3_r2_abort_forward q3 r2 pdr abort_forward
pdr_q3_r2_abort_owner q3 r2 pdr abort_owner
pdr_q3_r2_abort_held q3 r2 pdr abort_held
pdr_q3_r2_fetch_stable q3 r2 pdr fetch_stable
pdr_q3_r2_job_stable q3 r2 pdr job_stable
pdr_q3_r2_cpl_stable q3 r2 pdr cpl_stable
pdr_q2_r4_record_order q2 r4 pdr record_order
pdr_q2_r4_record_single q2 r4 pdr record_single
pdr_q2_r4_dispatch_entry q2 r4 pdr dispatch_entry
pdr_q2_r4_dispatch_single q2 r4 pdr dispatch_single
pdr_q2_r4_record_owner q2 r4 pdr record_owner
pdr_q2_r4_record_due q2 r4 pdr record_due
pdr_q2_r4_end_taken q2 r4 pdr end_taken
pdr_q2_r4_fetch_single q2 r4 pdr fetch_single
pdr_q2_r4_dispatch_slot q2 r4 pdr dispatch_slot
pdr_q2_r4_record_slot q2 r4 pdr record_slot
pdr_q2_r4_dispatch_enabled q2 r4 pdr dispatch_enabled
pdr_q2_r4_fetch_enabled q2 r4 pdr fetch_enabled
pdr_q2_r4_ack_clean q2 r4 pdr ack_clean
pdr_q2_r4_ack_expected q2 r4 pdr ack_expected
pdr_q2_r4_abort_forward q2 r4 pdr abort_forward
pdr_q2_r4_abort_owner q2 r4 pdr abort_owner
pdr_q2_r4_abort_held q2 r4 pdr abort_held
pdr_q2_r4_fetch_stable q2 r4 pdr fetch_stable
pdr_q2_r4_job_stable q2 r4 pdr job_stable
pdr_q2_r4_cpl_stable q2 r4 pdr cpl_stable
bmc_q2_r2 q2 r2 bmc
bmc_q3_r2 q3 r2 bmc
bmc_q2_r4 q2 r4 bmc
bmc_q2_r4_ci q2 r4 bmc
bmc_q2_r2_abort_owner q2 r2 bmc abort_owner
bmc_q2_r2_dispatch_entry q2 r2 bmc dispatch_entry
cover_q2_r2 q2 r2 cover
cover_q2_r4 q2 r4 cover ovl
pdr_q1_r2_dispatch_queued q1 r2 pdr rewind dispatch_queued
pdr_q2_r2_dispatch_queued q2 r2 pdr rewind dispatch_queued
bmc_q2_r2_rewind q2 r2 bmc rewind rewind_bmc
bmc_q2_r2_rewind_ci q2 r2 bmc rewind rewind_bmc
cover_q2_r2_rewind q2 r2 cover rewind rewind_cover
quick_q2_r2 q2 r2 bmc
quick_q2_r2_reset1 q2 r2 bmc reset1

[options]
pdr: mode prove
bmc: mode bmc
cover: mode cover
cover: vcd off
bmc_q2_r2: depth 32
bmc_q3_r2: depth 24
bmc_q2_r4: depth 40
bmc_q2_r4_ci: depth 36
bmc_q2_r2_abort_owner: depth 46
bmc_q2_r2_dispatch_entry: depth 46
cover_q2_r2: depth 46
cover_q2_r4: depth 36
cover_q2_r2_rewind: depth 30
bmc_q2_r2_rewind: depth 32
bmc_q2_r2_rewind_ci: depth 28
quick_q2_r2: depth 20
quick_q2_r2_reset1: depth 22

[engines]
pdr: abc pdr
~pdr: smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS rtl/pkg/ev_pkg.sv -f rtl/csr/ev_csr.f \
  dv/formal/ring/ev_ring_pkg.sv dv/formal/ring/ev_ring_host.sv dv/formal/ring/ev_ring_seq_model.sv \
  dv/formal/ring/ev_ring_fetch_model.sv dv/formal/ring/ev_ring_cpl_model.sv \
  dv/formal/ring/ev_ring_harness.sv --top ev_ring_harness \
q1: -G NumActive=1 \
q2: -G NumActive=2 \
q3: -G NumActive=3 \
reset1: -G ResetCycles=1 \
rewind: -G TailRewind=1 \
r2: -G LgRing=1 -G LgCq=1
r4: -G LgRing=2 -G LgCq=2
prep -top ev_ring_harness
rewind_cover: chformal -assert -remove
rewind_cover: chformal -cover -remove t:$check c:*cover_rewind_* %d
ovl: chformal -cover -remove t:$check c:*cover_overlap %d
record_order: chformal -assert -remove t:$check c:record_order %d
record_single: chformal -assert -remove t:$check c:record_single %d
dispatch_entry: chformal -assert -remove t:$check c:dispatch_entry c:lemma_abort_* c:lemma_entry_* %u %u %d
dispatch_single: chformal -assert -remove t:$check c:dispatch_single %d
record_owner: chformal -assert -remove t:$check c:record_owner c:lemma_* %u %d
record_due: chformal -assert -remove t:$check c:record_due %d
end_taken: chformal -assert -remove t:$check c:end_taken %d
fetch_single: chformal -assert -remove t:$check c:fetch_single %d
dispatch_slot: chformal -assert -remove t:$check c:dispatch_slot %d
record_slot: chformal -assert -remove t:$check c:record_slot %d
dispatch_enabled: chformal -assert -remove t:$check c:dispatch_enabled c:lemma_* %u %d
fetch_enabled: chformal -assert -remove t:$check c:fetch_enabled c:lemma_* %u %d
ack_clean: chformal -assert -remove t:$check c:ack_clean %d
ack_expected: chformal -assert -remove t:$check c:ack_expected %d
abort_forward: chformal -assert -remove t:$check c:abort_forward c:lemma_* %u %d
abort_owner: chformal -assert -remove t:$check c:abort_owner c:lemma_abort_* %u %d
abort_held: chformal -assert -remove t:$check c:abort_held %d
fetch_stable: chformal -assert -remove t:$check c:fetch_stable %d
job_stable: chformal -assert -remove t:$check c:job_stable %d
cpl_stable: chformal -assert -remove t:$check c:cpl_stable %d
dispatch_queued: chformal -assert -remove t:$check c:*dispatch_queued_lemmas %d
rewind_bmc: chformal -assert -remove t:$check c:*lemma_* c:*dispatch_queued_lemmas %u %i

[files]
rtl/pkg/ev_pkg.sv rtl/pkg/ev_pkg.sv
rtl/csr rtl/csr
dv/formal/ring dv/formal/ring
