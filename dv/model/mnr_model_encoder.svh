// Convolutional encoder

class mnr_model_encoder;

  static function void encode(bit bits[$], ref bit coded[$]);
    logic [6:0] history = '0;
    coded.delete();
    foreach (bits[n]) begin
      history = {bits[n], history[6:1]};
      coded.push_back(^(history & 7'o171));
      coded.push_back(^(history & 7'o133));
    end
  endfunction

endclass
