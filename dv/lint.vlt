// Testbench lint waivers

`verilator_config

// Monitors, models and drivers woken by a clock edge keep their own state with blocking
// assignments, in program order. None of them is a register of the design.
lint_off -rule BLKSEQ -file "*dv/*"

// Testbench state starts from its declaration, because a testbench has no reset of its own
lint_off -rule PROCASSINIT -file "*dv/*"

// Cycle numbers and deadlines are longint, and int latencies, offsets and constants are
// sign-extended into them, which is the arithmetic the tests need
lint_off -rule WIDTHEXPAND -file "*dv/*" -match "*expects 64 bits*generates 32 bits*"

// Model functions take int indices and whole words and use the bits they need
lint_off -rule UNUSEDSIGNAL -file "*dv/*" -match "Bits of function variable are not used*"

// Tests take task outputs they do not need into locals, and the bench keeps the stream's beat
// index and the last read's RVALID cycle for tests that want them
lint_off -rule UNUSEDSIGNAL -file "*dv/top/oph_tb_top.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/top/oph_tb_*.svh"

// The scoreboard takes the whole TUSER and reads the region and coordinate from it
lint_off -rule UNUSEDSIGNAL -file "*dv/top/oph_tb_scoreboard.sv" -match "*'i_feat_tuser'*"

// The host's requests come from the tests, which stop them around a reset themselves
lint_off -rule UNUSEDSIGNAL -file "*dv/top/oph_tb_host.sv" -match "*'i_rst_n'*"

// Proof wrappers connect every port of their unit, and some helper registers and constants
// serve only the one-expression properties under FORMAL. The bench connects every wrapper
// output, and takes NUM_LANES from the test runner like the other benches.
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/*"
lint_off -rule UNUSEDPARAM -file "*dv/formal/*"

// The merge's progress properties look back over the engine latency on purpose
lint_off -rule TICKCOUNT -file "*dv/formal/oph_formal_merge.sv"

// The engine bench keeps its reference model class in the bench package
lint_off -rule DECLFILENAME -file "*dv/engine/oph_tb_engine_pkg.sv"

// Each RAM's backdoor process answers a read request into the one shared word
lint_off -rule MULTIDRIVENPROC -file "*dv/engine/oph_tb_engine.sv" -match "*'backdoor_word'*"

// The top bench and the register block's proof wrapper set counter values by force and release
lint_off -rule MULTIDRIVEN -file "*rtl/oph_csr_counter.sv" -match "*'count_r'*"

// The formal bench builds oph_fifo at depth 3, where its own count bound is always met
lint_off -rule CMPCONST -file "*rtl/oph_fifo.sv" -match "Comparison is constant*"

// The histogram unit bench holds oph_hist alone, which uses few of the register map's
// constants, and the test runner passes NUM_LANES to every bench
lint_off -rule UNUSEDPARAM -file "*rtl/oph_csr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*dv/hist/oph_tb_hist.sv" -match "*'NUM_LANES'*"

// The histogram unit bench's steps are objects that the file reader fills and the players
// read, which the lint pass does not follow, and they carry the names of the signals they drive
lint_off -rule UNUSEDSIGNAL -file "*dv/hist/oph_tb_hist.sv"
lint_off -rule VARHIDDEN -file "*dv/hist/oph_tb_hist.sv"
lint_off -rule DECLFILENAME -file "*dv/hist/oph_tb_hist.sv" -match "*'Step'*"

