# clu's payload and word RAM macros in one row along the bottom edge, pins to the right, 24 um apart
# so that each pin side keeps a channel of rows for its tie cells and buffers
set macro_rows {
  u_payload_ram*g_column??0??* 4.1
  u_payload_ram*g_column??1??* 28.1
  u_payload_ram*g_column??2??* 52.1
  u_word_ram*g_column??0??* 76.1
  u_word_ram*g_column??1??* 100.1
}

foreach {pattern x} $macro_rows {
  foreach inst [[ord::get_db_block] getInsts] {
    if {[[$inst getMaster] isBlock] && [string match $pattern [$inst getName]]} {
      place_macro -macro_name [$inst getName] -location [list $x 4.2] -orientation MY
    }
  }
}
