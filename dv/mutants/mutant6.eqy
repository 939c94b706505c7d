[gold]
read_slang -I gold/rtl --top abd_rdo_regs gold/rtl/common/abd_sync_bits.v gold/rtl/common/abd_reset_sync.v gold/rtl/rdo/abd_rdo_regs.v
prep -flatten -top abd_rdo_regs
memory_map

[gate]
read_slang -I gate/rtl --top abd_rdo_regs gate/rtl/common/abd_sync_bits.v gate/rtl/common/abd_reset_sync.v gate/rtl/rdo/abd_rdo_regs.v
prep -flatten -top abd_rdo_regs
memory_map

# The decode wires are left unmatched, so the proof sees that the scalar index and the scalar
# range test come from one address
[match *]
gold-nomatch is_*
gold-nomatch scalar_*
gold-nomatch local_rdata

[collect *]
group *

[strategy sat]
use sat
depth 5
