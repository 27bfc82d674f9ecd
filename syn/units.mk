# Units of the layout, roughly smaller ones first, and the settings that differ between them.
# FK_PARAMS_<unit> is the parameter set of a unit laid out at a reduced size (empty at full size);
# synthesis, the layout and the equivalence check of the routed netlist all read it from here.
# FK_UTILIZATION_<unit> is the core utilization of the floorplan in percent, macros included.
# FK_MACRO_PLACEMENT_<unit> names a script in syn/ that places the unit's macros in place of the
# flow's macro placer.
# FK_PLACE_DENSITY_<unit> is the target density of global placement (0.60 unless given).
# FK_HOLD_MARGIN_<unit> is the hold slack in ps that timing repair aims for (0 unless given).

FK_UNITS := fk_lru fk_btc fk_csr fk_smx fk_rtree fk_sched fk_cmdq fk_kvdma fk_pgm fk_qk fk_pv

FK_PARAMS_fk_kvdma := Build=fk_pkg::BUILD_SMALL
FK_PARAMS_fk_pgm := Build=fk_pkg::BUILD_SMALL
# fk_qk and fk_pv keep 95,902 and 157,811 of their small build's 307,630 and 456,237 cells with
# two heads and one. The heads are identical copies side by side, fed by the same K or V and
# merged or emitted by logic that does not grow with them, so a path through one head or the
# merge lanes has the same depth with fewer. Only the snapshot's row select in fk_pv is
# narrower, as the rows of the missing heads read zero.
FK_PARAMS_fk_qk := Build=fk_pkg::BUILD_SMALL NumHeads=2
FK_PARAMS_fk_pv := Build=fk_pkg::BUILD_SMALL NumHeads=1

FK_UTILIZATION_DEFAULT := 45
FK_UTILIZATION_fk_csr := 15
# fk_rtree is nearly all node table macros (96 of fakeram7_2048x39). At 40% the macro placer
# spreads them over the die and leaves the lookup logic in narrow gaps far from the ports, and at
# 55% the macros stand in rows beside one channel that holds the logic.
FK_UTILIZATION_fk_rtree := 55
FK_UTILIZATION_fk_pgm := 30
# At the default density fk_pgm's cells spread over its 30% die, and the reset's wires to its page
# counts grow too long for the recovery checks at the slow corner
FK_PLACE_DENSITY_fk_pgm := 0.70
FK_UTILIZATION_fk_kvdma := 40
# fk_lru's 256 link macros stand in a regular array of its own (syn/lru_macros.tcl), whose
# three rows of groups need a core of at least 404 um and channels between them
FK_UTILIZATION_fk_lru := 40
FK_MACRO_PLACEMENT_fk_lru := lru_macros.tcl

# fk_pv's output banks missed hold at the fast corner by 10.5 ps at a macro's data input after
# detailed routing, which moved wires that hold repair had timed from the global route
FK_HOLD_MARGIN_fk_pv := 30
# fk_rtree missed hold at the fast corner by 1.1 ps after detailed routing
FK_HOLD_MARGIN_fk_rtree := 10
# fk_lru's paths from the write copies to its macros' write addresses lose 25 to 30 ps of hold at
# the fast corner in detailed routing (-3.0 ps with no margin, -1.7 ps with 15)
FK_HOLD_MARGIN_fk_lru := 40
