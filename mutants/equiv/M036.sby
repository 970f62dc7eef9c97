[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS srg_pkg.sv srg_divstep_pkg.sv srg_mult32_pipe.sv srg_keygen_divstep_pass.sv srg_keygen_divstep_pass_mutant.sv mult_free.sv divstep_pass_miter.sv --top divstep_pass_miter
prep -top divstep_pass_miter
