[gold]
read_slang -G SETS=2 -f gold.f --top sfx_sharer_filter_equiv
prep -top sfx_sharer_filter_equiv
memory_map
opt -fast

[gate]
read_slang -G SETS=2 -f gate.f --top sfx_sharer_filter_equiv
prep -top sfx_sharer_filter_equiv
memory_map
opt -fast

# MOVE PATH KEPT INSIDE ONE PARTITION
# from_occupied differs when move_from names no slot, so it cannot be a match
# point. The other nets are left unmatched so that the slot_occupied partition
# computes to_hit from move_from and slot_valid through move_ok, instead of
# taking to_hit, move_valid or the slot reads as free inputs.
[match *]
gold-nomatch u_filter.u_pin_table.from_occupied
gold-nomatch u_filter.u_pin_table.from_select
gold-nomatch u_filter.u_pin_table.to_hit
gold-nomatch u_filter.u_pin_table.move_valid
gold-nomatch u_filter.u_pin_table.read_valid
gold-nomatch u_filter.read_valid
gold-nomatch u_filter.move_ok

# One partition per net rather than per bit, and one per register array, to
# keep the number of solver runs down. The record RAM stays one word per
# partition, because PDR does not finish on it as a whole.
[partition *]
merge * \1
merge u_filter.u_pin_table.slot_set[]
merge u_filter.u_pin_table.slot_way[]
merge u_filter.u_occupancy.*
merge u_filter.age_entry_q[]
merge client.*
merge cfg.*

# STRATEGIES
# PDR proves the partition that holds the mutated line and the wide slot muxes,
# on which SAT induction runs out of time. SAT induction takes the rest, with
# PDR behind it.
[strategy pdr_first]
use sby
engine abc pdr
apply sfx_sharer_filter_equiv.u_filter.u_pin_table.slot_occupied
apply sfx_sharer_filter_equiv.u_filter.u_pin_table.slot_record
apply sfx_sharer_filter_equiv.u_filter.u_pin_table.slot_way.0
apply sfx_sharer_filter_equiv.u_filter.probe_pinned
apply sfx_sharer_filter_equiv.u_filter.probe_stale

[strategy sat]
use sat
depth 5
timeout 10

[strategy pdr]
use sby
engine abc pdr
