# Unpacker mutant m35 equivalence

# The changed constant is the chroma head of a layer without a chroma plane,
# which only the video unpacker reads. The graphics unpacker (OUT_PPC 2, the
# default) is therefore checked as a whole, with its head1 nets unmatched so
# that their partitions reach to the unpacker's outputs. The unchanged
# aligner, pixel decoder, FIFO and RAM wrappers are black boxes, whose inputs
# eqy still proves equal. The format decode is a case table that prep turns
# into a ROM, which memory_map makes logic again for the solvers.

[gold]
read_slang -D SYNTHESIS --ignore-assertions --keep-hierarchy rtl/mdp_pkg.sv rtl/mdp_regs_pkg.sv rtl/mdp_ram_1p.sv rtl/mdp_fifo.sv rtl/mdp_unpack_align.sv rtl/mdp_unpack_rgb.sv rtl/mdp_csc_upsample.sv rtl/mdp_unpack_frame.sv rtl/mdp_unpack.sv --top mdp_unpack
hierarchy -top mdp_unpack
blackbox mdp_ram_1p* mdp_fifo* mdp_unpack_align* mdp_unpack_rgb*
flatten
prep -top mdp_unpack
memory_map

[gate]
read_slang -D SYNTHESIS --ignore-assertions --keep-hierarchy rtl/mdp_pkg.sv rtl/mdp_regs_pkg.sv rtl/mdp_ram_1p.sv rtl/mdp_fifo.sv rtl/mdp_unpack_align.sv rtl/mdp_unpack_rgb.sv rtl/mdp_csc_upsample.sv build/eqy/m35/mdp_unpack_frame.sv rtl/mdp_unpack.sv --top mdp_unpack
hierarchy -top mdp_unpack
blackbox mdp_ram_1p* mdp_fifo* mdp_unpack_align* mdp_unpack_rgb*
flatten
prep -top mdp_unpack
memory_map

[match *]
gold-nomatch *head1*
gate-nomatch *head1*

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
