// Global widths, build codes and stream timing

// builds
localparam integer RBX_BUILD_REGEN = 0;
localparam integer RBX_BUILD_TRANSP = 1;
localparam integer RBX_BUILD_CMDRX = 2;

// ports
localparam integer RBX_ADC_W = 14;
localparam integer RBX_DAC_W = 14;
localparam integer RBX_GAIN_W = 8;
localparam integer RBX_APB_AW = 13;
localparam integer RBX_APB_DW = 32;
localparam integer RBX_SOFT_W = 6;
localparam integer RBX_TC_TDATA_W = 8;

// uplink channels: 1 or 2 (rbx_top parameter CHANNELS)
localparam integer RBX_CHANNELS_MAX = 2;

// streams
localparam integer RBX_IQ_W = 16;
localparam integer RBX_STROBE_DIV = 8;

// oscillators and turnaround
localparam integer RBX_NCO_W = 40;
localparam integer RBX_MN_W = 12;
localparam integer RBX_RNG_W = 12;
localparam integer RBX_APPLY_LATENCY = 48;
localparam integer RBX_APPLY_HOLD_MAX = 32;

// sin/cos unit
localparam integer RBX_TRIG_PHASE_W = 20;
localparam integer RBX_TRIG_W = 16;
localparam integer RBX_SINCOS_LAT = 4;

// identification
localparam [15:0] RBX_ID_MAGIC = 16'h5242;
localparam [7:0] RBX_ID_VERSION = 8'h11;
