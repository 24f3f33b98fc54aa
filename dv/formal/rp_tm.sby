[tasks]
safety
service
dropmode
trip

[options]
safety:   mode bmc
safety:   depth 24
service:  mode bmc
service:  depth 30
dropmode: mode prove
dropmode: depth 4
trip:     mode bmc
trip:     depth 25

[engines]
safety:   smtbmc bitwuzla
service:  btor btormc
dropmode: smtbmc yices
trip:     btor btormc

[script]
safety:   read_slang -F rtl/rp_tm.f -D RP_FORMAL_PACKET -D RP_FORMAL_ORDER rp_freelist_formal.sv rp_tm_formal.sv --top rp_tm_formal
service:  read_slang -F rtl/rp_tm.f -D RP_FORMAL_SERVICE rp_tm_formal.sv --top rp_tm_formal
dropmode: read_slang -F rtl/rp_tm.f -D RP_FORMAL_DROPMODE rp_tm_formal.sv --top rp_tm_formal
trip:     read_slang -F rtl/rp_tm.f -D RP_FORMAL_TRIP rp_tm_formal.sv --top rp_tm_formal
prep -top rp_tm_formal

[files]
rtl ../../rtl
rp_freelist_formal.sv
rp_tm_formal.sv
