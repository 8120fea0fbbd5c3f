[tasks]
handshake
vid_lead
ratio

[options]
handshake: mode prove
vid_lead: mode prove
ratio: mode prove
ratio: depth 8

[engines]
handshake: abc pdr
vid_lead: abc pdr
ratio: smtbmc yices

[script]
handshake: read_slang -I. -DCHECK_HANDSHAKE kpu_sync.v kpu_dvfs_table.v kpu_dvfs_plane.v kpu_dvfs.v kpu_dvfs_formal.sv --top kpu_dvfs_formal
vid_lead: read_slang -I. -DCHECK_VID_LEAD kpu_sync.v kpu_dvfs_table.v kpu_dvfs_plane.v kpu_dvfs.v kpu_dvfs_formal.sv --top kpu_dvfs_formal
ratio: read_slang -I. -DCHECK_RATIO kpu_sync.v kpu_dvfs_table.v kpu_dvfs_plane.v kpu_dvfs.v kpu_dvfs_formal.sv --top kpu_dvfs_formal
prep -top kpu_dvfs_formal

[files]
../rtl/include/kpu_defs.vh
../rtl/common/kpu_sync.v
../rtl/dvfs/kpu_dvfs_table.v
../rtl/dvfs/kpu_dvfs_plane.v
../rtl/dvfs/kpu_dvfs.v
kpu_dvfs_formal.sv
