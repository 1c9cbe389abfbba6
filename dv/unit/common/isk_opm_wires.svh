// Operand memory port wires
wire m_rd_valid;
wire m_rd_ready;
wire [`ISK_SLOT_W-1:0] m_rd_slot;
wire [`ISK_REG_IDX_W-1:0] m_rd_reg;
wire [`ISK_BEAT_IDX_W-1:0] m_rd_beat;
wire m_rd_final;
wire m_rd_rsp_valid;
wire [`ISK_BEAT_W-1:0] m_rd_rsp_data;
wire m_wr_valid;
wire m_wr_ready;
wire [`ISK_SLOT_W-1:0] m_wr_slot;
wire [`ISK_REG_IDX_W-1:0] m_wr_reg;
wire [`ISK_BEAT_IDX_W-1:0] m_wr_beat;
wire [`ISK_BEAT_W-1:0] m_wr_data;
wire m_wr_final;
