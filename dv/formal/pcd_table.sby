[options]
mode prove
# The table unit alone with MAX_PIXELS 16 and free inputs. Headers come at any time, items
# leave ingest naming the set of their view (or of the view before it for three cycles after
# a header), leave the matrix once counted, and pile-up reads name a set with items in flight.
# Register requests come one at a time, each after the last one has completed. Unbounded by
# abc pdr: the port never reads or writes a pixel or curve bank, a coefficient set, a table
# identifier or a valid bit of a set that the open view or an item in flight names, and never
# meets a pile-up read of the same bank; the unit's in-flight counts match the items in flight
# and the shadow stays busy while any of them names it.

[engines]
abc pdr

[script]
read_slang -D FORMAL vhc_pcd_pkg.sv vhc_ram_sp.sv vhc_pcd_table_port.sv vhc_pcd_table.sv pcd_table_fv.sv --top pcd_table_fv
prep -top pcd_table_fv

[files]
../../rtl/vhc_pcd_pkg.sv
../../rtl/vhc_ram_sp.sv
../../rtl/vhc_pcd_table_port.sv
../../rtl/vhc_pcd_table.sv
pcd_table_fv.sv
