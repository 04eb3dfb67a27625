# ============================================================================
# formal.mk : free page list proof
# ============================================================================

FORMAL += formal-free_list

FREE_LIST_FORMAL_BUILD := $(BUILD)/formal/free_list
FREE_LIST_SBY          := dv/formal/free_list/free_list.sby

formal-free_list:
	@mkdir -p $(FREE_LIST_FORMAL_BUILD)
	sby -f -d $(FREE_LIST_FORMAL_BUILD)/prove $(FREE_LIST_SBY) prove
	sby -f -d $(FREE_LIST_FORMAL_BUILD)/bmc $(FREE_LIST_SBY) bmc
	sby -f -d $(FREE_LIST_FORMAL_BUILD)/cover $(FREE_LIST_SBY) cover
