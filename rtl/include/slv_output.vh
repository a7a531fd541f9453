// cycles from the last vector's llrs at the lane output to the tile's last beat on the port
localparam SLV_OUT_LAT = 8;
