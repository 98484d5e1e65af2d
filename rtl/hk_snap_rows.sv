// Two row buffers that take raw beats, calibrated elements and window shifts.
module hk_snap_rows
  import hk_pkg::*;
#(
    localparam int unsigned BEAT_IDX_W = (HK_ROW_BEATS > 1) ? $clog2(HK_ROW_BEATS) : 1
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // RAW BEATS
    input  logic                      beat_valid_i,
    input  logic                      beat_buffer_i,
    input  logic  [   BEAT_IDX_W-1:0] beat_index_i,
    input  logic  [HK_AXI_DATA_W-1:0] beat_data_i,
    // CALIBRATED ELEMENTS
    input  logic                      cal_valid_i,
    input  logic                      cal_buffer_i,
    input  logic  [ HK_ROW_IDX_W-1:0] cal_index_i,
    input  cf16_t                     cal_data_i,
    // ELEMENT READ
    input  logic                      read_buffer_i,
    input  logic  [ HK_ROW_IDX_W-1:0] read_index_i,
    output cf16_t                     read_data_o,
    // WINDOW
    input  logic                      shift_i,
    input  logic                      window_buffer_i,
    output cf16_t [   HK_SUB_LEN-1:0] window_o
);

  `include "hk_assert.svh"

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned INDEX_CHECK_W = HK_ROW_IDX_W + 1;
  localparam int unsigned ELEM_W = $bits(cf16_t);
  localparam int unsigned BEAT_SHIFT = $clog2(HK_ELEMS_PER_BEAT);

  cf16_t [          BUFFERS-1:0][HK_ROW_LEN-1:0] row_q;
  cf16_t [HK_ELEMS_PER_BEAT-1:0]                 beat_elems;

  always_comb begin
    for (int unsigned lane = 0; lane < HK_ELEMS_PER_BEAT; lane++) begin
      beat_elems[lane] = beat_data_i[lane*ELEM_W+:ELEM_W];
    end
  end

  // ---------------------------------------------------------------------------
  // STORAGE
  // ---------------------------------------------------------------------------
  // Only the window buffer shifts, and only the other buffer takes beats and
  // calibrated elements, so the cases never meet on one element.
  always_ff @(posedge clk_i) begin
    for (int unsigned buffer = 0; buffer < BUFFERS; buffer++) begin
      if (shift_i && (window_buffer_i == 1'(buffer))) begin
        row_q[buffer] <= row_q[buffer] >> $bits(cf16_t);
      end else begin
        for (int unsigned beat = 0; beat < HK_ROW_BEATS; beat++) begin
          for (int unsigned lane = 0; lane < HK_ELEMS_PER_BEAT; lane++) begin
            if (cal_valid_i && (cal_buffer_i == 1'(buffer)) &&
                (cal_index_i == HK_ROW_IDX_W'(beat * HK_ELEMS_PER_BEAT + lane))) begin
              row_q[buffer][beat*HK_ELEMS_PER_BEAT+lane] <= cal_data_i;
            end else if (beat_valid_i && (beat_buffer_i == 1'(buffer)) &&
                         (beat_index_i == BEAT_IDX_W'(beat))) begin
              row_q[buffer][beat*HK_ELEMS_PER_BEAT+lane] <= beat_elems[lane];
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // READ PORTS
  // ---------------------------------------------------------------------------
  assign read_data_o = row_q[read_buffer_i][read_index_i];

  always_comb begin
    for (int unsigned element = 0; element < HK_SUB_LEN; element++) begin
      window_o[element] = row_q[window_buffer_i][element];
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HK_ASSERT(ShiftApartFromBeats, shift_i && beat_valid_i |-> window_buffer_i != beat_buffer_i)
  `HK_ASSERT(ShiftApartFromCal, shift_i && cal_valid_i |-> window_buffer_i != cal_buffer_i)
  logic                    cal_meets_beat;
  logic [HK_ROW_IDX_W-1:0] cal_beat;

  assign cal_meets_beat = cal_valid_i && beat_valid_i && (cal_buffer_i == beat_buffer_i);
  assign cal_beat       = cal_index_i >> BEAT_SHIFT;

  `HK_ASSERT(CalApartFromBeat, cal_meets_beat |-> cal_beat != HK_ROW_IDX_W'(beat_index_i))
  `HK_ASSERT(CalIndexRange,
             cal_valid_i |-> INDEX_CHECK_W'(cal_index_i) < INDEX_CHECK_W'(HK_ROW_LEN))
  `HK_ASSERT(ReadIndexRange, INDEX_CHECK_W'(read_index_i) < INDEX_CHECK_W'(HK_ROW_LEN))

endmodule
