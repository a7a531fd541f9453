// cycles from the last vector's llrs at the lane output to the tile's last beat written into the fifo
localparam SLV_OUT_WR_LAT = 3;

// cycles from the last vector's llrs at the lane output to the tile's last beat on the port
localparam SLV_OUT_LAT = 6;
