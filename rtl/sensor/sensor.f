kpu_sensor.v
