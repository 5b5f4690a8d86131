# mdp_regs_bank with mdp_regs_commit: active banks change only at their owner's commit

[tasks]
banks
points

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions mdp_pkg.sv mdp_regs_pkg.sv mdp_regs_bank.sv --top mdp_regs_bank
read_slang --ignore-assertions mdp_pkg.sv mdp_regs_pkg.sv mdp_regs_commit.sv --top mdp_regs_commit
banks: read_slang mdp_pkg.sv mdp_regs_pkg.sv formal_regs_commit.sv --top formal_regs_commit -G COMMIT_POINTS=0
points: read_slang mdp_pkg.sv mdp_regs_pkg.sv formal_regs_commit.sv --top formal_regs_commit -G COMMIT_POINTS=1
points: chformal -assert -remove c:* c:decided_at_point c:go_pending %u %d
prep -flatten -top formal_regs_commit

[files]
../../rtl/mdp_pkg.sv
../../rtl/mdp_regs_pkg.sv
../../rtl/mdp_regs_bank.sv
../../rtl/mdp_regs_commit.sv
../../dv/formal/formal_regs_commit.sv
