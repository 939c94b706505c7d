[gold]
read_slang -I gold/rtl --top abd_acc_seeds gold/rtl/acc/abd_acc_seeds.v
prep -flatten -top abd_acc_seeds
memory_map

[gate]
read_slang -I gate/rtl --top abd_acc_seeds gate/rtl/acc/abd_acc_seeds.v
prep -flatten -top abd_acc_seeds
memory_map

# Only ports and registers are matched. The registered sed valid and seed lanes stay unmatched,
# because the fault changes the lanes only on cycles whose valid is low, and each partition must
# carry both registers itself to see that.
[match *]
nodefault
gold-nomatch valid_reg
gold-nomatch seed_valid_reg
gold-match *_reg*
gold-match s_*
gold-match clk
gold-match rst
gold-match release_tag
gold-match read_tag_high
gold-match read_half
gold-match read_id
gold-match live
gold-match seq
gold-match known_count
gold-match count_final
gold-match count
gold-match seed_cap
gold-match window_cap
gold-match read_row

[strategy sat]
use sat
depth 5
