`verilator_config

// The writer takes both table banks in the 24-record layout and the 24-bit allocation map
// of the PRB header, and reads only the first ALLOCS records and bits of them.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/wr/cm_wr_ctx.v" -match "*'start_tab'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/wr/cm_wr_ctx.v" -match "*'cond_amap'*"

// The sums RAM takes the 5-bit allocation index of the report walk and addresses with its
// low bits only when ALLOCS is smaller than 17.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/wr/cm_wr_sum.v" -match "*'rd_alloc'*"

// The deprecoder's per-allocation tables are indexed by the 5-bit allocation index of its
// streams, whose values stay below ALLOCS. With ALLOCS below 17 the high index bits are
// zero, so the index is wider than the table and its high bits go unused.
lint_off -rule WIDTHTRUNC -file "*/rtl/tpd/cm_tpd_in.v" -match "Bit extraction of *requires *bit index*"
lint_off -rule WIDTHTRUNC -file "*/rtl/tpd/cm_tpd_seq.v" -match "Bit extraction of *requires *bit index*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/tpd/cm_tpd_in.v" -match "*'acc_index'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/tpd/cm_tpd_in.v" -match "*'flag_index'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/tpd/cm_tpd_seq.v" -match "*'flag_index'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/tpd/cm_tpd_seq.v" -match "*'done_alloc'*"
