# Constant tables and arrays whose every port has a constant address (delay lines) are mapped
# to logic and flops before the flow checks memory sizes, because that check is meant for
# RAMs that need a macro. Splitting the table muxes first keeps synthesis from turning them
# back into ROMs.
bmuxmap
memory_collect
memory_map -rom-only

foreach memory [tee -q -s result.string select -list t:\$mem_v2] {
  set ports [tee -q -s result.string select -count $memory %ci1:+\$mem_v2\[RD_ADDR,WR_ADDR\]]
  if {[lindex $ports 0] == 1} {
    memory_map $memory
  }
}
