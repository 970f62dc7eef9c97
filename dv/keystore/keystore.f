rtl/common/srg_pkg.sv
rtl/common/srg_frame.sv
rtl/common/srg_ram_sp.sv
rtl/shared/srg_keystore_pkg.sv
rtl/shared/srg_keystore_access.sv
rtl/shared/srg_keystore_records.sv
rtl/shared/srg_keystore_overlap.sv
rtl/shared/srg_keystore_search.sv
rtl/shared/srg_keystore_engine.sv
rtl/shared/srg_keystore.sv
dv/keystore/tb_keystore.sv
dv/keystore/keystore_props.sv
