module gd_basis_map (
    input      [5:0] s_column,
    output reg [3:0] m_branch,
    output reg [2:0] m_order
);

  always @(*) begin
    case (s_column)
      // branch 0 (q 0, m 0)
      6'd0: begin
        m_branch = 4'd0;
        m_order  = 3'd0;
      end
      6'd1: begin
        m_branch = 4'd0;
        m_order  = 3'd1;
      end
      6'd2: begin
        m_branch = 4'd0;
        m_order  = 3'd2;
      end
      6'd3: begin
        m_branch = 4'd0;
        m_order  = 3'd3;
      end
      6'd4: begin
        m_branch = 4'd0;
        m_order  = 3'd4;
      end
      6'd5: begin
        m_branch = 4'd0;
        m_order  = 3'd5;
      end
      6'd6: begin
        m_branch = 4'd0;
        m_order  = 3'd6;
      end

      // branch 3 (q 1, m 0)
      6'd7: begin
        m_branch = 4'd3;
        m_order  = 3'd0;
      end
      6'd8: begin
        m_branch = 4'd3;
        m_order  = 3'd1;
      end
      6'd9: begin
        m_branch = 4'd3;
        m_order  = 3'd2;
      end
      6'd10: begin
        m_branch = 4'd3;
        m_order  = 3'd3;
      end
      6'd11: begin
        m_branch = 4'd3;
        m_order  = 3'd4;
      end

      // branch 6 (q 2, m 0)
      6'd12: begin
        m_branch = 4'd6;
        m_order  = 3'd0;
      end
      6'd13: begin
        m_branch = 4'd6;
        m_order  = 3'd1;
      end
      6'd14: begin
        m_branch = 4'd6;
        m_order  = 3'd2;
      end
      6'd15: begin
        m_branch = 4'd6;
        m_order  = 3'd3;
      end
      6'd16: begin
        m_branch = 4'd6;
        m_order  = 3'd4;
      end

      // branch 9 (q 3, m 0)
      6'd17: begin
        m_branch = 4'd9;
        m_order  = 3'd0;
      end
      6'd18: begin
        m_branch = 4'd9;
        m_order  = 3'd1;
      end
      6'd19: begin
        m_branch = 4'd9;
        m_order  = 3'd2;
      end
      6'd20: begin
        m_branch = 4'd9;
        m_order  = 3'd3;
      end
      6'd21: begin
        m_branch = 4'd9;
        m_order  = 3'd4;
      end

      // lag 1 branches, orders 3 and 5
      6'd22: begin
        m_branch = 4'd1;
        m_order  = 3'd2;
      end
      6'd23: begin
        m_branch = 4'd1;
        m_order  = 3'd4;
      end
      6'd24: begin
        m_branch = 4'd4;
        m_order  = 3'd2;
      end
      6'd25: begin
        m_branch = 4'd4;
        m_order  = 3'd4;
      end
      6'd26: begin
        m_branch = 4'd7;
        m_order  = 3'd2;
      end
      6'd27: begin
        m_branch = 4'd7;
        m_order  = 3'd4;
      end
      6'd28: begin
        m_branch = 4'd10;
        m_order  = 3'd2;
      end
      6'd29: begin
        m_branch = 4'd10;
        m_order  = 3'd4;
      end

      // lag 2 branches, order 3
      6'd30: begin
        m_branch = 4'd2;
        m_order  = 3'd2;
      end
      6'd31: begin
        m_branch = 4'd5;
        m_order  = 3'd2;
      end
      6'd32: begin
        m_branch = 4'd8;
        m_order  = 3'd2;
      end
      6'd33: begin
        m_branch = 4'd11;
        m_order  = 3'd2;
      end

      // neighbor branches
      6'd34: begin
        m_branch = 4'd12;
        m_order  = 3'd0;
      end
      6'd35: begin
        m_branch = 4'd12;
        m_order  = 3'd2;
      end
      6'd36: begin
        m_branch = 4'd13;
        m_order  = 3'd0;
      end
      6'd37: begin
        m_branch = 4'd14;
        m_order  = 3'd0;
      end
      6'd38: begin
        m_branch = 4'd14;
        m_order  = 3'd2;
      end
      6'd39: begin
        m_branch = 4'd15;
        m_order  = 3'd0;
      end

      default: begin
        m_branch = 4'd0;
        m_order  = 3'd0;
      end
    endcase
  end

endmodule
