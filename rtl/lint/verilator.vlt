`verilator_config

// The include files hold shared constants (LDM_*), and each module uses only a few
lint_off -rule UNUSEDPARAM -file "*rtl/include/*"
lint_off -rule UNUSEDPARAM -file "*" -match "*Parameter is not used: 'LDM_*"

// The synchronizer chain is clocked data inside and the core's asynchronous reset at its end
lint_off -rule SYNCASYNCNET -file "*rtl/wrap/ldm_reset_sync.v"

// Bound checkers take whole channels and read only what their properties need
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/*"

// Checker scoreboards are procedural models that update their own variables in clocked blocks
lint_off -rule BLKSEQ -file "*dv/checkers/*"

// The testbench observes the gate enables and SRAM selects by hierarchical name
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/ldm_core.v" -match "*'core_gate_en'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/ldm_core.v" -match "*'core_sram_sel_any'*"

// The high significand pieces are 8 bits wide, so the top bits of their 16 x 16 products are zero
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/ldm_fp32_mul.v" -match "*'prod_*_s2'*"

// Linted alone, the binary32 units take the reset at their own port, where the bound checkers' disable iff reads as a synchronous use
lint_off -rule SYNCASYNCNET -file "*rtl/core/ldm_fp32_*.v" -match "*'rst_n'*"
lint_off -rule SYNCASYNCNET -file "*rtl/core/ldm_bf16_round.v" -match "*'rst_n'*"
lint_off -rule SYNCASYNCNET -file "*rtl/core/ldm_pool_lane_bf16.v" -match "*'rst_n'*"
lint_off -rule SYNCASYNCNET -file "*rtl/core/ldm_opt_*_bf16.v" -match "*'rst_n'*"
lint_off -rule SYNCASYNCNET -file "*rtl/core/ldm_opt_*_f32.v" -match "*'rst_n'*"

// The AES pipeline linted alone takes the reset at its own port in the same way
lint_off -rule SYNCASYNCNET -file "*rtl/core/ldm_aes.v" -match "*'rst_n'*"

// The LQ build writes pooled vectors to memory and leaves the core's stream port open
lint_off -rule PINCONNECTEMPTY -file "*rtl/lq/ldm_lq_top.v" -match "*'vec_*'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/lq/ldm_lq_top.v" -match "*'clk_vec'*"

// The LQ build reads pooled gradients from memory and leaves the core's gradient stream port open
lint_off -rule PINCONNECTEMPTY -file "*rtl/lq/ldm_lq_top.v" -match "*'gs_*'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/lq/ldm_lq_top.v" -match "*'clk_gs'*"
