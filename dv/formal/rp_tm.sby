[tasks]
cells
packet
order
service
dropmode
trip

[options]
cells:    mode bmc
cells:    depth 30
packet:   mode bmc
packet:   depth 30
order:    mode bmc
order:    depth 30
service:  mode bmc
service:  depth 26
dropmode: mode prove
dropmode: depth 4
trip:     mode cover
trip:     depth 40

[engines]
cells:    btor btormc
packet:   btor btormc
order:    btor btormc
service:  btor btormc
dropmode: smtbmc yices
trip:     smtbmc yices

[script]
cells:    read_slang -F rtl/rp_tm.f rp_freelist_formal.sv rp_tm_formal.sv --top rp_tm_formal
packet:   read_slang -F rtl/rp_tm.f -D RP_FORMAL_PACKET rp_tm_formal.sv --top rp_tm_formal
order:    read_slang -F rtl/rp_tm.f -D RP_FORMAL_ORDER rp_tm_formal.sv --top rp_tm_formal
service:  read_slang -F rtl/rp_tm.f -D RP_FORMAL_SERVICE rp_tm_formal.sv --top rp_tm_formal
dropmode: read_slang -F rtl/rp_tm.f -D RP_FORMAL_DROPMODE rp_tm_formal.sv --top rp_tm_formal
trip:     read_slang -F rtl/rp_tm.f -D RP_FORMAL_TRIP -D RP_MAX_TRIP_BYTES=768 rp_tm_formal.sv --top rp_tm_formal
prep -top rp_tm_formal

[files]
rtl ../../rtl
rp_freelist_formal.sv
rp_tm_formal.sv
