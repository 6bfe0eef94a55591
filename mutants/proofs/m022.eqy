[gold]
read_slang rtl/swr_pkg.sv rtl/swr_itr_pkg.sv rtl/swr_itr_taps.sv rtl/swr_itr_nco.sv rtl/swr_itr_interp.sv rtl/swr_itr_pack.sv mutants/proofs/m022_scope.sv --top m022_scope
prep -flatten -top m022_scope
memory_map
sim -clock clk -resetn rst_n -rstlen 3 -n 2 -w m022_scope

[gate]
read_slang rtl/swr_pkg.sv rtl/swr_itr_pkg.sv rtl/swr_itr_taps.sv rtl/swr_itr_nco.sv rtl/swr_itr_interp.sv build/mutants/proofs/m022/rtl/swr_itr_pack.sv mutants/proofs/m022_scope.sv --top m022_scope
prep -flatten -top m022_scope
memory_map
sim -clock clk -resetn rst_n -rstlen 3 -n 2 -w m022_scope

# Only the erasure flag of the flush word's lane at the held count differs. It
# reads a held flag at or above the held count, and those flags stay clear while
# a sector is open as long as a slot decides at most 8 bits, which the NCO's
# count guarantees. The held state, the word being formed and the slot count
# from the NCO through the interpolator's delay stay unmatched, so that this
# relation lies inside one partition.
[match *]
gold-nomatch nco_slot
gold-nomatch interp_slot
gold-nomatch u_nco.nco_slot
gold-nomatch u_nco.count
gold-nomatch u_interp.*slot*
gold-nomatch u_pack.*slot*
gold-nomatch u_pack.held_erase_q
gold-nomatch u_pack.held_q
gold-nomatch u_pack.closed_q
gold-nomatch u_pack.live
gold-nomatch u_pack.buf_erase
gold-nomatch u_pack.rest_erase
gold-nomatch u_pack.total
gold-nomatch u_pack.held_next
gold-nomatch u_pack.out_c
gold-nomatch u_pack.push_c
gold-nomatch u_pack.close_c
gold-nomatch u_pack.flush_c

# Stateless partitions pass in one step, the rest go to PDR.
[strategy sat]
use sat
depth 1

[strategy sby]
use sby
engine abc pdr
