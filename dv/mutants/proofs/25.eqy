[gold]
read_slang -D SYNTHESIS -F gold/rtl/btn_core.f --top btn_core -GZ=4 -GSLOTS=2 --keep-hierarchy
hierarchy -top btn_core
blackbox =* =btn_core %d
prep -top btn_core
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS -F gate/rtl/btn_core.f --top btn_core -GZ=4 -GSLOTS=2 --keep-hierarchy
hierarchy -top btn_core
blackbox =* =btn_core %d
prep -top btn_core
memory_map
opt_clean

[collect *]
join *

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
