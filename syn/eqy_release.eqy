# Unit of a release against the present RTL, for make eqy_release

# Read both as the flow reads them, with the RAM wrappers as black boxes. eqy fails to partition the read and write
# ports of the small arrays (the FIFOs), so they become flops as in synthesis.
[gold]
read_slang -D SYNTHESIS --compat=vcs --ignore-assertions --blackboxed-module nbl_ram_1p --blackboxed-module nbl_ram_2p -I @GOLD_RTL@ -f @GOLD_F@ --top @TOP@ @PARAMS@
hierarchy -check -top @TOP@
proc
flatten
memory_collect
memory_map

[gate]
read_slang -D SYNTHESIS --compat=vcs --ignore-assertions --blackboxed-module nbl_ram_1p --blackboxed-module nbl_ram_2p -I @GATE_RTL@ -f @GATE_F@ --top @TOP@ @PARAMS@
hierarchy -check -top @TOP@
proc
flatten
memory_collect
memory_map

# Try induction first, then a complete engine on what it leaves open
[strategy sat]
use sat
depth @DEPTH@

[strategy pdr]
use sby
engine abc pdr
