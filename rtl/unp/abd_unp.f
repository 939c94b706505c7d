rtl/unp/abd_unp_vote.v
rtl/unp/abd_unp_time.v
rtl/unp/abd_unp_tables.v
rtl/unp/abd_unp.v
