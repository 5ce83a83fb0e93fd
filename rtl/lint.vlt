`verilator_config
// Package constants serve every unit, so each unit's build leaves some unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
// The queue id enum names its members QUEUE_*, which contain the word "queue".
lint_off -rule SYMRSVDWORD -file "*rtl/pkg/*"
// Assertions read the synchronized reset in their disable iff, which is not a synchronous use.
lint_off -rule SYNCASYNCNET -file "*rtl/common/lrs_rst_sync.sv"
