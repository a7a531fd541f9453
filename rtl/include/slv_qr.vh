// cycles from lane start to R, Z and permutation valid
localparam SLV_QR_LAT = 44;
