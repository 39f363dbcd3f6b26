// Counter prediction of build U

// Counter model of build U for the shared checks
function automatic gfh_counter_model new_counter_model();
  gfh_counter_model model = new(refmodel);
  return model;
endfunction
