kpu_dvfs_table.v
kpu_dvfs_plane.v
kpu_dvfs.v
