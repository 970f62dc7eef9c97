[tasks]
own
data
zero
claim
cover

[options]
own: mode prove
own: depth 6
data: mode bmc
data: depth 24
zero: mode bmc
zero: depth 40
claim: mode prove
claim: depth 4
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
own: read_slang -D SYNTHESIS -D OWN_ONLY srg_pkg.sv ram_sp_formal.sv srg_keystore_pkg.sv srg_keystore_access.sv srg_keystore_records.sv srg_keystore_overlap.sv srg_keystore_search.sv srg_keystore_engine.sv srg_keystore.sv keystore_formal.sv --top keystore_formal
data: read_slang -D SYNTHESIS srg_pkg.sv ram_sp_formal.sv srg_keystore_pkg.sv srg_keystore_access.sv srg_keystore_records.sv srg_keystore_overlap.sv srg_keystore_search.sv srg_keystore_engine.sv srg_keystore.sv keystore_formal.sv --top keystore_formal
cover: read_slang -D SYNTHESIS srg_pkg.sv ram_sp_formal.sv srg_keystore_pkg.sv srg_keystore_access.sv srg_keystore_records.sv srg_keystore_overlap.sv srg_keystore_search.sv srg_keystore_engine.sv srg_keystore.sv keystore_formal.sv --top keystore_formal
zero: read_slang -D SYNTHESIS -D ZERO_ONLY -D FREE_PHASE srg_pkg.sv ram_sp_formal.sv srg_keystore_pkg.sv srg_keystore_access.sv srg_keystore_records.sv srg_keystore_overlap.sv srg_keystore_search.sv srg_keystore_engine.sv srg_keystore.sv keystore_formal.sv --top keystore_formal
claim: read_slang -D SYNTHESIS -D CLAIMS srg_pkg.sv ram_sp_formal.sv srg_keystore_pkg.sv srg_keystore_access.sv srg_keystore_records.sv srg_keystore_overlap.sv srg_keystore_search.sv srg_keystore_engine.sv srg_keystore.sv keystore_formal.sv --top keystore_formal
prep -top keystore_formal

[files]
../../rtl/common/srg_pkg.sv
ram_sp_formal.sv
../../rtl/shared/srg_keystore_pkg.sv
../../rtl/shared/srg_keystore_access.sv
../../rtl/shared/srg_keystore_records.sv
../../rtl/shared/srg_keystore_overlap.sv
../../rtl/shared/srg_keystore_search.sv
../../rtl/shared/srg_keystore_engine.sv
../../rtl/shared/srg_keystore.sv
keystore_formal.sv
