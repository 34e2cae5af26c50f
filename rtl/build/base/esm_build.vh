// Base build options
localparam integer OPT_SINR = 0;
localparam integer OPT_CAL = 0;
localparam integer OPT_EXPORT = 0;
