// Cover point tests of build T

// Servers 0, 1 and 2 refuse every login, so the connection moves through them in index order,
// one attempt each, and the backlog is requested from server 3
task test_cover_server_3();
  logic [31:0] status;
  start(4'b1111);
  write(REG_ATTEMPTS, 1);
  for (int n = 0; n < 3; n++) tcp.reject_logins[n] = 1_000;
  prepublish(600);
  join_session(1'b1, '0, 1, 4'b1111);
  feed(100, 4, 300);
  expect_complete(800_000);
  for (int n = 0; n < 3; n++) begin
    check(tcp.logins_to[n] == 1, $sformatf("one login to server %0d (%0d)", n, tcp.logins_to[n]));
    check(requests_to(n) == 0, $sformatf("nothing requested from server %0d", n));
  end
  check(tcp.logins_to[3] > 0 && requests_to(3) > 0, $sformatf(
        "logged in to server 3 and requested there (%0d requests)", requests_to(3)));
  check(open_servers() == "0,1,2,3", $sformatf("connections opened to 0,1,2,3 (%s)", open_servers()
        ));
  read(REG_STATUS, status);
  check(status[13:12] == 2'd3, $sformatf("STATUS.SERVER reads 3 (%0d)", status[13:12]));
  check(refmodel.losses == 0, "no LOSS");
  expect_irq_status(IRQ_FAILOVER, 1'b1, "FAILOVER");
  check_failure_rules("logins refused by servers 0 to 2", 3);
endtask
