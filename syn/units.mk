# Units of the layout, smaller ones first, and the settings that differ between them.
# FK_PARAMS_<unit> is the parameter set of a unit laid out at a reduced size (empty at full size);
# synthesis, the layout and the equivalence check of the routed netlist all read it from here.
# FK_UTILIZATION_<unit> is the core utilization of the floorplan in percent, macros included.

FK_UNITS := fk_lru fk_btc fk_csr fk_smx fk_rtree fk_sched fk_cmdq fk_kvdma fk_pgm fk_qk fk_pv

FK_PARAMS_fk_kvdma := Build=fk_pkg::BUILD_SMALL
FK_PARAMS_fk_pgm := Build=fk_pkg::BUILD_SMALL
FK_PARAMS_fk_qk := Build=fk_pkg::BUILD_SMALL
FK_PARAMS_fk_pv := Build=fk_pkg::BUILD_SMALL

FK_UTILIZATION_DEFAULT := 45
FK_UTILIZATION_fk_csr := 15
FK_UTILIZATION_fk_lru := 60
FK_UTILIZATION_fk_rtree := 40
FK_UTILIZATION_fk_pgm := 30
FK_UTILIZATION_fk_kvdma := 40
