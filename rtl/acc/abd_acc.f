rtl/acc/abd_acc_segment_node.v
rtl/acc/abd_acc_segment_total.v
rtl/acc/abd_acc_segment_sum.v
rtl/acc/abd_acc_segment_extreme.v
rtl/acc/abd_acc_moments.v
rtl/acc/abd_acc_merge.v
rtl/acc/abd_acc_route_mux.v
rtl/acc/abd_acc_route.v
rtl/acc/abd_acc_field.v
rtl/acc/abd_acc_pair.v
rtl/acc/abd_acc_resolve.v
rtl/acc/abd_acc_bank.v
rtl/acc/abd_acc_seeds.v
rtl/acc/abd_acc_send.v
rtl/acc/abd_acc_word.v
rtl/acc/abd_acc.v
