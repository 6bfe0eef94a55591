[gold]
read_slang rtl/swr_pkg.sv rtl/swr_eq_hold.sv rtl/swr_eq_state.sv rtl/swr_eq.sv --top swr_eq
prep -flatten -top swr_eq
sim -clock clk -resetn rst_n -rstlen 3 -n 2 -w swr_eq

[gate]
read_slang rtl/swr_pkg.sv build/mutants/proofs/m008/rtl/swr_eq_hold.sv rtl/swr_eq_state.sv rtl/swr_eq.sv --top swr_eq
prep -flatten -top swr_eq
sim -clock clk -resetn rst_n -rstlen 3 -n 2 -w swr_eq

# Both holding registers carry the fault. Its flag is read only while a word is
# held, and the look-ahead it gates is taken only when the held word leaves, so
# the hold state and everything up to those captures stay unmatched.
[match *]
gold-nomatch u_*_hold.flush_q
gold-nomatch u_*_hold.valid_q
gold-nomatch u_*_hold.leave
gold-nomatch u_*_hold.out_ahead
gold-nomatch u_*_hold.out_ctl
gold-nomatch emit_ctl
gold-nomatch u_state.emit_ctl
gold-nomatch emit
gold-nomatch ahead_ok
gold-nomatch window_c
gold-nomatch release_ctl
gold-nomatch release_now
gold-nomatch next_bit_ok
gold-nomatch bits
gold-nomatch shift
gold-nomatch level_c

# Stateless partitions pass in one step, the rest go to PDR.
[strategy sat]
use sat
depth 1

[strategy sby]
use sby
engine abc pdr
