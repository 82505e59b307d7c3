// ib_rbb_server.cc: OpenOCD remote_bitbang server for the test bench's JTAG TAP, and the
// launch of the debugger processes, over DPI-C.
//
// The server listens on 127.0.0.1 only, on a port the kernel chooses (bind to port 0), and
// takes one client. ib_rbb_step() is called on every edge of the debug clock by ib_jtag_rbb:
// it answers every queued read ('R') from the present TDO value and applies at most one pin
// write ('0'..'7': TCK, TMS, TDI) or reset ('r'..'u': TRST, SRST), so TCK changes at most once
// per debug clock edge. 'B'/'b' (blink) are ignored; 'Q' or a closed connection ends the
// session. The socket is non-blocking: an edge without input returns at once.
// Processes: ib_rbb_spawn() starts /bin/sh -c CMD in its own process group and returns its
// PID; ib_rbb_reap() polls its exit status without blocking; ib_rbb_kill() ends the group.
// The sockets are close-on-exec: the debugger processes do not inherit them.
#include <arpa/inet.h>
#include <errno.h>
#include <fcntl.h>
#include <netinet/in.h>
#include <netinet/tcp.h>
#include <signal.h>
#include <spawn.h>
#include <stdio.h>
#include <string.h>
#include <sys/socket.h>
#include <sys/types.h>
#include <sys/wait.h>
#include <unistd.h>

#include <string>

extern char** environ;

namespace {

struct RbbServer {
  int listen_fd = -1;
  int client_fd = -1;
  bool quit = false;
  std::string in;       // received, not yet processed
  size_t in_pos = 0;
  std::string out;      // answers not yet sent
  unsigned long long pin_writes = 0;
  unsigned long long reads = 0;
  unsigned char tck = 0;   // pin state, written to the outputs on every call
  unsigned char tms = 1;
  unsigned char tdi = 0;
  unsigned char trst_n = 1;
  unsigned char srst_n = 1;
};

RbbServer g_srv;

int set_nonblocking(int fd) {
  int flags = fcntl(fd, F_GETFL, 0);
  if (flags < 0) return -1;
  return fcntl(fd, F_SETFL, flags | O_NONBLOCK);
}

// Binds a TCP socket to 127.0.0.1 on a port the kernel chooses; returns the socket or -1 and
// the port in *port.
int bind_loopback(int* port) {
  int fd = socket(AF_INET, SOCK_STREAM | SOCK_CLOEXEC, 0);
  if (fd < 0) return -1;
  int one = 1;
  setsockopt(fd, SOL_SOCKET, SO_REUSEADDR, &one, sizeof(one));
  sockaddr_in addr;
  memset(&addr, 0, sizeof(addr));
  addr.sin_family = AF_INET;
  addr.sin_addr.s_addr = htonl(INADDR_LOOPBACK);
  addr.sin_port = 0;
  if (bind(fd, reinterpret_cast<sockaddr*>(&addr), sizeof(addr)) != 0) {
    close(fd);
    return -1;
  }
  socklen_t len = sizeof(addr);
  if (getsockname(fd, reinterpret_cast<sockaddr*>(&addr), &len) != 0) {
    close(fd);
    return -1;
  }
  *port = ntohs(addr.sin_port);
  return fd;
}

void flush_out() {
  while (g_srv.client_fd >= 0 && !g_srv.out.empty()) {
    ssize_t n = send(g_srv.client_fd, g_srv.out.data(), g_srv.out.size(), MSG_NOSIGNAL);
    if (n > 0) {
      g_srv.out.erase(0, static_cast<size_t>(n));
    } else if (n < 0 && (errno == EAGAIN || errno == EWOULDBLOCK || errno == EINTR)) {
      continue;
    } else {
      g_srv.quit = true;
      return;
    }
  }
}

// Reads what the client has sent; false when the connection is closed.
bool fill_in() {
  char buf[4096];
  if (g_srv.in_pos >= g_srv.in.size()) {
    g_srv.in.clear();
    g_srv.in_pos = 0;
  }
  ssize_t n = recv(g_srv.client_fd, buf, sizeof(buf), 0);
  if (n > 0) {
    g_srv.in.append(buf, static_cast<size_t>(n));
    return true;
  }
  if (n == 0) return false;
  return errno == EAGAIN || errno == EWOULDBLOCK || errno == EINTR;
}

int rbb_serve(unsigned char tdo);

}  // namespace

extern "C" {

// Opens the server; returns the port, or -1.
int ib_rbb_open() {
  if (g_srv.listen_fd >= 0) return -1;
  int port = 0;
  int fd = bind_loopback(&port);
  if (fd < 0) return -1;
  if (listen(fd, 1) != 0 || set_nonblocking(fd) != 0) {
    close(fd);
    return -1;
  }
  g_srv.listen_fd = fd;
  return port;
}

// A port on 127.0.0.1 that was free a moment ago (for the GDB server of the debugger), or -1.
int ib_rbb_free_port() {
  int port = 0;
  int fd = bind_loopback(&port);
  if (fd < 0) return -1;
  close(fd);
  return port;
}

// One debug clock edge. Returns 1 when a pin changed (the new values are in the outputs), 0
// when nothing changed, 2 when no client has connected yet, -1 once the session has ended.
int ib_rbb_step(unsigned char tdo, unsigned char* tck, unsigned char* tms, unsigned char* tdi,
                unsigned char* trst_n, unsigned char* srst_n) {
  int rc = rbb_serve(tdo);
  *tck = g_srv.tck;
  *tms = g_srv.tms;
  *tdi = g_srv.tdi;
  *trst_n = g_srv.trst_n;
  *srst_n = g_srv.srst_n;
  return rc;
}

}  // extern "C"

namespace {

int rbb_serve(unsigned char tdo) {
  if (g_srv.listen_fd < 0 || g_srv.quit) return -1;
  if (g_srv.client_fd < 0) {
    int fd = accept4(g_srv.listen_fd, nullptr, nullptr, SOCK_CLOEXEC);
    if (fd < 0) return 2;
    int one = 1;
    setsockopt(fd, IPPROTO_TCP, TCP_NODELAY, &one, sizeof(one));
    set_nonblocking(fd);
    g_srv.client_fd = fd;
  }
  if (g_srv.in_pos >= g_srv.in.size() && !fill_in()) {
    g_srv.quit = true;
    return -1;
  }
  int changed = 0;
  while (g_srv.in_pos < g_srv.in.size() && !changed) {
    char c = g_srv.in[g_srv.in_pos++];
    if (c >= '0' && c <= '7') {
      int v = c - '0';
      g_srv.tck = (v >> 2) & 1;
      g_srv.tms = (v >> 1) & 1;
      g_srv.tdi = v & 1;
      changed = 1;
      g_srv.pin_writes++;
    } else if (c >= 'r' && c <= 'u') {
      int v = c - 'r';
      g_srv.trst_n = !((v >> 1) & 1);
      g_srv.srst_n = !(v & 1);
      changed = 1;
    } else if (c == 'R') {
      g_srv.out.push_back(tdo ? '1' : '0');
      g_srv.reads++;
    } else if (c == 'Q') {
      g_srv.quit = true;
      break;
    }
    // 'B', 'b' and anything else: no effect
  }
  flush_out();
  if (g_srv.quit) return -1;
  return changed;
}

}  // namespace

extern "C" {

// Pin writes and TDO reads served so far.
void ib_rbb_counts(unsigned long long* pin_writes, unsigned long long* reads) {
  *pin_writes = g_srv.pin_writes;
  *reads = g_srv.reads;
}

void ib_rbb_close() {
  if (g_srv.client_fd >= 0) close(g_srv.client_fd);
  if (g_srv.listen_fd >= 0) close(g_srv.listen_fd);
  g_srv.client_fd = -1;
  g_srv.listen_fd = -1;
  g_srv.quit = true;
}

// Starts /bin/sh -c cmd in a new process group; returns its PID, or -1.
int ib_rbb_spawn(const char* cmd) {
  posix_spawnattr_t attr;
  if (posix_spawnattr_init(&attr) != 0) return -1;
  posix_spawnattr_setflags(&attr, POSIX_SPAWN_SETPGROUP);
  posix_spawnattr_setpgroup(&attr, 0);
  pid_t pid = -1;
  const char* argv[] = {"/bin/sh", "-c", cmd, nullptr};
  int rc = posix_spawn(&pid, "/bin/sh", nullptr, &attr, const_cast<char* const*>(argv), environ);
  posix_spawnattr_destroy(&attr);
  return rc == 0 ? static_cast<int>(pid) : -1;
}

// 1 with the exit status (the shell's: 128 + signal for a killed command) once pid has ended,
// 0 while it runs, -1 on an error.
int ib_rbb_reap(int pid, int* status) {
  int st = 0;
  pid_t r = waitpid(static_cast<pid_t>(pid), &st, WNOHANG);
  if (r == 0) return 0;
  if (r < 0) return -1;
  if (WIFEXITED(st)) *status = WEXITSTATUS(st);
  else if (WIFSIGNALED(st)) *status = 128 + WTERMSIG(st);
  else *status = 255;
  return 1;
}

// Ends the process group of pid (started by ib_rbb_spawn) and collects the process.
void ib_rbb_kill(int pid) {
  if (pid <= 0) return;
  kill(-static_cast<pid_t>(pid), SIGTERM);
  for (int i = 0; i < 50; i++) {
    int st = 0;
    if (waitpid(static_cast<pid_t>(pid), &st, WNOHANG) != 0) return;
    usleep(20000);
  }
  kill(-static_cast<pid_t>(pid), SIGKILL);
  int st = 0;
  waitpid(static_cast<pid_t>(pid), &st, 0);
}

}  // extern "C"
