// Lower of two ratios or two duties, for the resolver's modules.

function [RATIO_W-1:0] min_ratio;
  input [RATIO_W-1:0] left;
  input [RATIO_W-1:0] right;
  begin
    min_ratio = (left < right) ? left : right;
  end
endfunction

function [DUTY_W-1:0] min_duty;
  input [DUTY_W-1:0] left;
  input [DUTY_W-1:0] right;
  begin
    min_duty = (left < right) ? left : right;
  end
endfunction
