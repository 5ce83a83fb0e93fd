# SRAM macro placement
# Every macro has its pins on one long edge (the bottom at R0), so each row of macros turns
# that edge to the open core. The frame buffer lines the top edge, the CPU receive ring and
# the egress link lists line the bottom edge, and the database ways and queue lists sit back
# to back in the middle, with room at both ends for wires between the two halves.

proc place_sram {key x y orient} {
  foreach inst [[ord::get_db_block] getInsts] {
    set name [$inst getName]
    if {[[$inst getMaster] isBlock] && [string first $key [string map {\\ {}} $name]] == 0} {
      place_macro -macro_name $name -location [list $x $y] -orientation $orient
      return
    }
  }
  error "no SRAM macro under $key"
}

# frame buffer
place_sram {u_buf.u_ram.gen_macro.gen_bank[0].} 60.0 2050.0 R0
place_sram {u_buf.u_ram.gen_macro.gen_bank[1].} 1620.0 2050.0 R0

# CPU receive ring and egress link lists
set x 80.0
foreach key {u_cpu_rx.u_ram.gen_macro.gen_bank[0].gen_slice[0].
    u_cpu_rx.u_ram.gen_macro.gen_bank[0].gen_slice[1].
    g_egress[0]. g_egress[1]. g_egress[2]. g_egress[3]. g_egress[4].} {
  place_sram $key $x 30.0 MX
  set x [expr {$x + 436.8}]
}

# forwarding database ways and queue lists
place_sram {u_fdb.g_way[0].} 677.0 1150.0 R0
place_sram {u_fdb.g_way[1].} 1481.6 1150.0 R0
place_sram {u_qm.u_desc_ram.} 2286.2 1150.0 R0
place_sram {u_fdb.g_way[2].} 677.0 1351.4 MX
place_sram {u_fdb.g_way[3].} 1481.6 1351.4 MX
place_sram {u_qm.u_next_ram.} 2286.2 1351.4 MX
