// Full build options
localparam integer OPT_SINR = 1;
localparam integer OPT_CAL = 1;
localparam integer OPT_EXPORT = 1;
