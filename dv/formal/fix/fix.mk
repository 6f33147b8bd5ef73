# ev_fix busy against its requests: SymbiYosys proof and cover

FIX_FORMAL_DIR = $(BUILD)/formal/fix
FIX_FORMAL_SBY = dv/formal/fix/fix.sby
FIX_FORMAL_TASKS = prove cover
FIX_FORMAL_LIMIT = 300

FORMAL_TARGETS += formal-fix
FORMAL_CI_TARGETS += formal-fix
.PHONY: formal-fix $(addprefix formal-fix-,$(FIX_FORMAL_TASKS))

formal-fix: $(addprefix formal-fix-,$(FIX_FORMAL_TASKS))

$(addprefix formal-fix-,$(FIX_FORMAL_TASKS)): formal-fix-%: $(FIX_FORMAL_SBY) \
		dv/formal/fix/ev_fix_formal_pkg.sv dv/formal/fix/ev_fix_formal.sv rtl/fix/ev_fix.sv \
		rtl/xform/ev_gf_mul.sv rtl/pkg/ev_pkg.sv rtl/pkg/ev_typedef.svh
	$(call formal_task,$(FIX_FORMAL_SBY),$*,$(FIX_FORMAL_DIR),$(FIX_FORMAL_LIMIT))
