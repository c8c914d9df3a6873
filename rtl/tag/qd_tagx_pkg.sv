// Tag checker definitions

package qd_tagx_pkg;

  import qd_pkg::*;

  // Tag result of a request
  localparam int unsigned RES_W = 2;
  localparam logic [RES_W-1:0] RES_OK = 2'd0;
  localparam logic [RES_W-1:0] RES_MISM = 2'd1;
  localparam logic [RES_W-1:0] RES_ERR = 2'd2;

  // Read data waiting for its tag result
  localparam int unsigned RDAT_DEPTH = 64;

  // Completions made by the checker
  localparam int unsigned CMP_DEPTH = 8;

  function automatic qd_status_e res_status(logic [RES_W-1:0] res);
    case (res)
      RES_MISM: res_status = ST_TAG_MISM;
      RES_ERR:  res_status = ST_TAG_ERR;
      default:  res_status = ST_OK;
    endcase
  endfunction

endpackage
