kpu_sensor_channel.v
kpu_sensor_max.v
kpu_sensor_vote.v
kpu_sensor.v
