# mdp_pbuf_pass with mdp_pbuf_ring: passes read every published tile once per
# needed line, release only in the last needed pass or a skipped strip, never
# read a tile before its publication or after its release, and keep the level
# within the reservation and the ring. The buffer has 16 words in segments of
# one tile and walks have at most 3 strips of 3 tiles, so rings of two strips
# wrap. The task reach covers the ways of a walk.

[tasks]
luma
chroma
reach

[options]
reach: mode cover
reach: depth 40
~reach: mode prove

[engines]
~reach: abc pdr
reach: smtbmc bitwuzla

[script]
read_slang --ignore-assertions mdp_pkg.sv mdp_pbuf_ring.sv --top mdp_pbuf_ring -G WORDS=16 -G SEG_WORDS=4
luma: read_slang --ignore-assertions mdp_pkg.sv mdp_pbuf_pass.sv --top mdp_pbuf_pass -G ADDR_W=4 -G FILL_W=5 -G WALK_W=2
luma: read_slang mdp_pkg.sv formal_pbuf_pass.sv --top formal_pbuf_pass -G WORDS=16 -G WALK_W=2
chroma: read_slang --ignore-assertions mdp_pkg.sv mdp_pbuf_pass.sv --top mdp_pbuf_pass -G ADDR_W=4 -G FILL_W=5 -G WALK_W=2 -G CHROMA=1
reach: read_slang --ignore-assertions mdp_pkg.sv mdp_pbuf_pass.sv --top mdp_pbuf_pass -G ADDR_W=4 -G FILL_W=5 -G WALK_W=2
reach: read_slang mdp_pkg.sv formal_pbuf_pass.sv --top formal_pbuf_pass -G WORDS=16 -G WALK_W=2 -G COVER=1
chroma: read_slang mdp_pkg.sv formal_pbuf_pass.sv --top formal_pbuf_pass -G WORDS=16 -G WALK_W=2 -G CHROMA=1
prep -flatten -top formal_pbuf_pass

[files]
../../rtl/mdp_pkg.sv
../../rtl/mdp_pbuf_pass.sv
../../rtl/mdp_pbuf_ring.sv
../../dv/formal/formal_pbuf_pass.sv
