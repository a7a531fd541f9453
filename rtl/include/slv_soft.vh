// cycles from the first cycle of a candidate window to the vector's llrs
localparam SLV_SOFT_LAT = 16;
