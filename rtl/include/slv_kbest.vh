// cycles from a vector entering the search to the first cycle of its candidate window
localparam SLV_KB_LAT = 96;
