../../../rtl/ekt_stage_follower.v
tb_stage_follower.v
