# ev_wdma's stop and halt from ev_seq_job and the FAILED status: SymbiYosys proof and cover

JOB_FORMAL_DIR = $(BUILD)/formal/job
JOB_FORMAL_SBY = dv/formal/job/job.sby
JOB_FORMAL_TASKS = prove status cover
JOB_FORMAL_LIMIT = 300

FORMAL_TARGETS += formal-job
FORMAL_CI_TARGETS += formal-job
.PHONY: formal-job $(addprefix formal-job-,$(JOB_FORMAL_TASKS))

formal-job: $(addprefix formal-job-,$(JOB_FORMAL_TASKS))

$(addprefix formal-job-,$(JOB_FORMAL_TASKS)): formal-job-%: $(JOB_FORMAL_SBY) \
		dv/formal/job/ev_seq_job_props.sv dv/formal/job/ev_seq_job_formal.sv \
		rtl/seq/ev_seq_job.sv rtl/pkg/ev_pkg.sv
	$(call formal_task,$(JOB_FORMAL_SBY),$*,$(JOB_FORMAL_DIR),$(JOB_FORMAL_LIMIT))
