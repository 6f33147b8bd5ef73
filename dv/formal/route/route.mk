# Pass port and buffer port ownership of ev_seq_route: SymbiYosys proof and cover

ROUTE_DIR = $(BUILD)/formal/route
ROUTE_SBY = dv/formal/route/route.sby
ROUTE_TASKS = prove cover
ROUTE_LIMIT = 300

FORMAL_TARGETS += formal-route
FORMAL_CI_TARGETS += formal-route
.PHONY: formal-route $(addprefix formal-route-,$(ROUTE_TASKS))

formal-route: $(addprefix formal-route-,$(ROUTE_TASKS))

$(addprefix formal-route-,$(ROUTE_TASKS)): formal-route-%: $(ROUTE_SBY) $(FORMAL_BIND_ROUTE) \
		dv/formal/route/ev_seq_route_formal.sv rtl/seq/ev_seq_route.sv rtl/pkg/ev_pkg.sv
	$(call formal_task,$(ROUTE_SBY),$*,$(ROUTE_DIR),$(ROUTE_LIMIT))
