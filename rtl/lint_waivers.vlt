`verilator_config

// The recall bound is a limit of the specification that only the home
// interface checker and the tests read
lint_off -rule UNUSEDPARAM -file "*rtl/fl_pkg.sv" -match "*'RECALL_BOUND'*"

// req_beats() takes the whole flit so callers stay simple, but reads two fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/fl_pkg.sv" -match "*'flit'*"

// The synchronizer flops are reset asynchronously on purpose and their output
// is the synchronous release of every other flop's asynchronous reset
lint_off -rule SYNCASYNCNET -file "*rtl/prim/fl_reset_sync.sv"

// The response logic takes the whole descriptor of the op in EX but reads
// only the fields that shape the response
lint_off -rule UNUSEDSIGNAL -file "*rtl/fl_lb_response.sv" -match "*'ex_desc_i'*"
