`verilator_config

// The writer takes both table banks in the 24-record layout and the 24-bit allocation map
// of the PRB header, and reads only the first ALLOCS records and bits of them.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/wr/cm_wr_ctx.v" -match "*'start_tab'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/wr/cm_wr_ctx.v" -match "*'cond_amap'*"

// The sums RAM takes the 5-bit allocation index of the report walk and addresses with its
// low bits only when ALLOCS is smaller than 17.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/wr/cm_wr_sum.v" -match "*'rd_alloc'*"
