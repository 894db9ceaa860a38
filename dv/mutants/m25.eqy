# m25 against erd_out in the small build. The data and write enables of the
# banks are left unmatched, so each bank write is compared as a whole.
[gold]
read_slang -D SYNTHESIS -G NMAX=16 erd_pkg_small.sv erd_ram_sp.sv erd_out.sv --top erd_out
prep -top erd_out
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS -G NMAX=16 erd_pkg_small.sv erd_ram_sp.sv erd_out_m25.sv --top erd_out
prep -top erd_out
memory_map
opt_clean

[script]
hierarchy -top erd_out

[match erd_out]
gold-nomatch bank_wdata*
gate-nomatch bank_wdata*
gold-nomatch g_bank.*.u_ram.i_wdata*
gate-nomatch g_bank.*.u_ram.i_wdata*
gold-nomatch bank_we*
gate-nomatch bank_we*
gold-nomatch g_bank.*.u_ram.i_we*
gate-nomatch g_bank.*.u_ram.i_we*
gold-nomatch g_bank.*.u_ram.i_en*
gate-nomatch g_bank.*.u_ram.i_en*

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
