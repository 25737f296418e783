set top $::env(DESIGN_NAME)

proc count_port_bits {top label} {
  puts "$label: [tee -q -s result.string select -count $top/x:*]"
}

# Delete the outputs that the buffers in a selection drive, with those
# buffers. A buffer onto an internal wire stays, as logic reads that wire.
proc drop_outputs {top selection} {
  select -set drop @$selection $top/t:\$_BUF_ %i $top/o:* %ci1:+\[Y\] %i
  delete @drop %co1:+\[Y\] $top/o:* %i @drop
}

# BLACK BOXES TO PORTS
flatten
foreach box $::env(SYNTH_BLACKBOXES) {
  expose -evert $top/t:$box
}
opt_clean -purge
splitnets -ports -format _ $top/x:*
insbuf $top
count_port_bits $top "Port bits after evert"

# FEEDTHROUGHS AND TIES
# Remove every output bit wired straight from an input or tied to a constant.
# Such a net runs between two black boxes, or between a black box and the
# unit's boundary, so it belongs to the assembly and carries no logic here.
select -set wired $top/w:* %co1:+\$_BUF_\[A\] $top/t:\$_BUF_ %i
select -set feed $top/i:* $top/t:\$_BUF_ @wired %d %u %co*:+\$_BUF_\[A,Y\]
drop_outputs $top feed
select -set undriven $top/o:* $top/c:* %co1 %d
delete @undriven
select -set unloaded $top/i:* $top/c:* %ci1 $top/i:* %i %d
delete @unloaded
count_port_bits $top "Port bits without feedthroughs"

# COPIES
# A net that leaves for several black boxes keeps one output bit. Merging the
# buffers that insbuf put on each copy leaves the others wired to the one kept.
opt_merge $top
insbuf $top
select -set copies $top/o:* %co*:+\$_BUF_\[A,Y\]
drop_outputs $top copies
count_port_bits $top "Port bits without copies"

yosys rename -unescape $top/x:*
select -clear
