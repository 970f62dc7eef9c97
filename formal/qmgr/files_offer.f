srg_pkg.sv
srg_core_pkg.sv
srg_qmgr_pkg.sv
srg_qmgr_offer.sv
ram_1r1w_free.sv
qmgr_offer_bound.sv
