`include "slv_params.vh"
`include "slv_axis.vh"

  logic clk;
  logic rst_n;

  logic s_apb_psel;
  logic s_apb_penable;
  logic s_apb_pwrite;
  logic [SLV_APB_AW-1:0] s_apb_paddr;
  logic [SLV_APB_DW-1:0] s_apb_pwdata;
  logic [SLV_APB_DW/8-1:0] s_apb_pstrb;
  logic [2:0] s_apb_pprot;
  wire [SLV_APB_DW-1:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;

  logic s_re_tvalid;
  wire s_re_tready;
  logic [SLV_AXIS_W-1:0] s_re_tdata;
  logic s_re_tlast;
  logic [SLV_RE_USER_W-1:0] s_re_tuser;

  logic s_ch_tvalid;
  wire s_ch_tready;
  logic [SLV_AXIS_W-1:0] s_ch_tdata;
  logic s_ch_tlast;
  logic [SLV_CH_USER_W-1:0] s_ch_tuser;

  wire m_llr_tvalid;
  logic m_llr_tready;
  wire [SLV_AXIS_W-1:0] m_llr_tdata;
  wire [SLV_KEEP_W-1:0] m_llr_tkeep;
  wire m_llr_tlast;
  wire [SLV_LLR_USER_W-1:0] m_llr_tuser;

  logic slot_strobe;
  logic symbol_strobe;
  logic [SLV_TIME_W-1:0] time_count;

  wire irq;

  slv_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .s_re_tvalid  (s_re_tvalid),
      .s_re_tready  (s_re_tready),
      .s_re_tdata   (s_re_tdata),
      .s_re_tlast   (s_re_tlast),
      .s_re_tuser   (s_re_tuser),
      .s_ch_tvalid  (s_ch_tvalid),
      .s_ch_tready  (s_ch_tready),
      .s_ch_tdata   (s_ch_tdata),
      .s_ch_tlast   (s_ch_tlast),
      .s_ch_tuser   (s_ch_tuser),
      .m_llr_tvalid (m_llr_tvalid),
      .m_llr_tready (m_llr_tready),
      .m_llr_tdata  (m_llr_tdata),
      .m_llr_tkeep  (m_llr_tkeep),
      .m_llr_tlast  (m_llr_tlast),
      .m_llr_tuser  (m_llr_tuser),
      .slot_strobe  (slot_strobe),
      .symbol_strobe(symbol_strobe),
      .time_count   (time_count),
      .irq          (irq)
  );
