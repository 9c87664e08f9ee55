`verilator_config
// The shared SRAM wrappers read the NPU's include file, of which they use one value
lint_off -rule UNUSEDPARAM -file "*rtl/include/wf_params.vh"
